# Register file macros of 128 x 64 keep their pins on the left edge
# Their width (8.36 um) is off the grid of the vertical tracks, so a macro
# mirrored about the y axis puts every pin between two tracks, where the
# router cannot reach it. Such a macro is turned back in its own place.
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} {
    continue
  }
  set orient [$inst getOrient]
  set index [lsearch -exact {MY R180} $orient]
  if {$index < 0} {
    continue
  }
  set box [$inst getBBox]
  set units [[ord::get_db_block] getDbUnitsPerMicron]
  set x [expr {double([$box xMin]) / $units}]
  set y [expr {double([$box yMin]) / $units}]
  set new_orient [lindex {R0 MX} $index]
  puts "macro_orient: [$inst getName] from $orient to $new_orient at $x $y"
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $new_orient
  $inst setPlacementStatus $status
}
