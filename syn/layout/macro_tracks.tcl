# Macros of MACRO_TRACK_MASTERS onto the routing grid, after macro placement

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set core [$block getCoreArea]

# The 128 x 64 register file's own supply rails on M4 stop 24 nm short of its
# pins. The router reaches such a pin by a via from the next track above, and
# that via's M4 pad clears the rails (40 nm at their corners) only when the
# track lies 15 to 23 nm outside the pin column. The placer sets a macro's x
# to any nanometre, so we move it by under half a track pitch to put that
# track 19 nm outside its pins.
set outside [ord::microns_to_dbu 0.019]

# Shift, within half a step, that puts coordinate onto the grid
proc grid_shift { coordinate pattern } {
  lassign $pattern origin count step
  set shift [expr { ($origin - $coordinate) % $step }]
  if { $shift > $step / 2 } {
    set shift [expr { $shift - $step }]
  }
  return $shift
}

# The same shift, or one a step further the other way where the first would
# leave the core
proc inside_shift { shift step low high core_low core_high } {
  if { $low + $shift < $core_low || $high + $shift > $core_high } {
    set shift [expr { $shift > 0 ? $shift - $step : $shift + $step }]
  }
  return $shift
}

foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if { [lsearch -exact $::env(MACRO_TRACK_MASTERS) $master] < 0 } {
    continue
  }
  set name [$inst getName]
  set box [$inst getBBox]

  # Pin column
  set pin_layer ""
  set pin_x_min ""
  set pin_x_max ""
  set pin_y ""
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if { [$mterm getSigType] ne "SIGNAL" } {
      continue
    }
    set pin_box [$iterm getBBox]
    if { $pin_x_min eq "" } {
      set pin_x_min [$pin_box xMin]
      set pin_x_max [$pin_box xMax]
      set pin_y [expr { ([$pin_box yMin] + [$pin_box yMax]) / 2 }]
      set pin_layer [[[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getTechLayer] getName]
    }
    set pin_x_min [expr { min($pin_x_min, [$pin_box xMin]) }]
    set pin_x_max [expr { max($pin_x_max, [$pin_box xMax]) }]
  }
  set layer [$tech findLayer $pin_layer]
  if { $pin_x_min eq "" || [$layer getDirection] ne "HORIZONTAL" } {
    puts "macro_tracks: $name ($master, [$inst getOrient]) has no pins on a horizontal layer, left in place"
    continue
  }
  set upper [$tech findRoutingLayer [expr { [$layer getRoutingLevel] + 1 }]]
  set x_pattern [[$block findTrackGrid $upper] getGridPatternX 0]
  set y_pattern [[$block findTrackGrid $layer] getGridPatternY 0]

  # Track above, just outside the pins
  if { $pin_x_min == [$box xMin] } {
    set dx [grid_shift [expr { $pin_x_min - $outside }] $x_pattern]
  } elseif { $pin_x_max == [$box xMax] } {
    set dx [grid_shift [expr { $pin_x_max + $outside }] $x_pattern]
  } else {
    puts "macro_tracks: $name ($master, [$inst getOrient]) has its pins off its left and right edges, left in place"
    continue
  }

  # Pin centres on the pin layer's tracks
  set dy [grid_shift $pin_y $y_pattern]

  set dx [inside_shift $dx [lindex $x_pattern 2] [$box xMin] [$box xMax] [$core xMin] [$core xMax]]
  set dy [inside_shift $dy [lindex $y_pattern 2] [$box yMin] [$box yMax] [$core yMin] [$core yMax]]

  # The placer locks its macros
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr { $x + $dx }] [expr { $y + $dy }]
  $inst setPlacementStatus $status
  puts "macro_tracks: $name ([$inst getOrient]) moved by $dx, $dy dbu to [$inst getLocation]"
}
