# M5 blockages over the pin edge of MACRO_TRACK_MASTERS, before global routing

set block [ord::get_db_block]
set tech [ord::get_db_tech]

# The router may also reach a pin of the 128 x 64 register file from an M5
# track above the macro. Such a track lies over the pins or over the 24 nm
# between the pins and the macro's own M4 supply rails, and the via's M4 pad
# then shorts or crowds the rails. We block every M5 track over the macro
# within 100 nm of its pin edge, and keep the blockage the M5 spacing away
# from the track outside the pins that macro_tracks.tcl set up.
set reach [ord::microns_to_dbu 0.100]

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
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if { [$mterm getSigType] ne "SIGNAL" } {
      continue
    }
    set pin_box [$iterm getBBox]
    if { $pin_x_min eq "" } {
      set pin_x_min [$pin_box xMin]
      set pin_x_max [$pin_box xMax]
      set pin_layer [[[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getTechLayer] getName]
    }
    set pin_x_min [expr { min($pin_x_min, [$pin_box xMin]) }]
    set pin_x_max [expr { max($pin_x_max, [$pin_box xMax]) }]
  }
  set layer [$tech findLayer $pin_layer]
  if { $pin_x_min eq "" || [$layer getDirection] ne "HORIZONTAL" } {
    puts "macro_pin_blockages: $name ($master, [$inst getOrient]) has no pins on a horizontal layer, left open"
    continue
  }
  set upper [$tech findRoutingLayer [expr { [$layer getRoutingLevel] + 1 }]]
  lassign [[$block findTrackGrid $upper] getGridPatternX 0] origin count step
  set half_width [expr { [$upper getWidth] / 2 }]

  # Band from the pin edge into the macro
  if { $pin_x_min == [$box xMin] } {
    set low [$box xMin]
    set high [expr { [$box xMin] + $reach }]
  } elseif { $pin_x_max == [$box xMax] } {
    set low [expr { [$box xMax] - $reach }]
    set high [$box xMax]
  } else {
    puts "macro_pin_blockages: $name ($master, [$inst getOrient]) has its pins off its left and right edges, left open"
    continue
  }

  # Tracks inside the band, with their wire width
  set first [expr { $origin + (($low - $origin + $step - 1) / $step) * $step }]
  if { $first > $high } {
    continue
  }
  set last $first
  while { $last + $step <= $high } {
    incr last $step
  }
  set x_low [expr { $first - $half_width }]
  set x_high [expr { $last + $half_width }]
  odb::dbObstruction_create $block $upper $x_low [$box yMin] $x_high [$box yMax]
  puts "macro_pin_blockages: $name ([$inst getOrient]) [$upper getName] blocked from $x_low to $x_high dbu"
}
