# Forssa-IDX layout constraints, ASAP7 units (ps)

set clock_period 2500

# Block ports keep a fifth of the period outside the unit
set port_delay_max 500
set port_delay_min 50

# Hold budget of a unit border
# Every register of the design hangs on one clock tree. At the fast corner we
# allow the earliest register of one unit to receive the clock up to 60 ps
# later than the earliest register of another, a bound that the top-level
# tree must meet. A driver keeps its output steady for 20 ps after the clock
# of the register behind it, which a register's clock to output delay gives
# without buffers, and a receiver takes its input as changing from 40 ps
# before its own earliest register, so the two sides add up to the skew bound
# with no credit for the wire.
set border_skew 60
set border_hold_output 20
set border_hold_input [expr {$border_hold_output - $border_skew}]

create_clock -name clk -period $clock_period [get_ports clk]

# The neighbouring units run on the same clock tree. Their borders are timed
# against a virtual clock whose source latency the layout keeps equal to the
# arrival of clk at this unit's registers. Against clk itself, whose arrival at
# the ports is zero, every input would miss hold by the tree's insertion delay.
create_clock -name clk_border -period $clock_period

# Budgets of the unit borders, per port, from syn/layout/borders.py
array set border_output {}
array set border_input {}
array set border_reference {}
set border_reference_default {}
foreach name {BORDER_BUDGETS BORDER_REFERENCES} {
  if {![info exists ::env($name)] || ![file readable $::env($name)]} {
    error "fx_layout.sdc: $name does not name a readable file"
  }
  source $::env($name)
}
set unit [current_design]

# Units of the index engine have border budgets. A block such as the
# hash-join engine has none, so every port keeps the block port delays.
set has_borders [expr {[llength [array names border_input $unit,*]] > 0
  || [llength [array names border_output $unit,*]] > 0}]

# Inputs: the receiver gets the period less the driver's budget and the wire
# In a unit with borders the reset comes from the top level's synchronizer, a
# register on the same tree, so it takes the border's hold budget as well. A
# block's own reset is a block port.
set border_inputs {}
foreach port [delete_from_list [all_inputs] [get_ports clk]] {
  set name [get_name $port]
  regsub {\[\d+\]$} $name {} base
  # A bit of a bus can have a budget of its own
  set key $unit,$base
  if {[info exists border_input($unit,$name)]} {
    set key $unit,$name
  }
  set delay $port_delay_max
  set hold $port_delay_min
  if {[info exists border_input($key)]} {
    set delay $border_input($key)
  }
  if {[info exists border_input($key)] || ($has_borders && $base eq "rst_n")} {
    set hold $border_hold_input
    lappend border_inputs $port
  }
  set_input_delay -clock clk_border -max $delay $port
  set_input_delay -clock clk_border -min $hold $port
}

# Outputs: setup against the border clock
foreach port [all_outputs] {
  set name [get_name $port]
  regsub {\[\d+\]$} $name {} base
  set key $unit,$base
  if {[info exists border_output($unit,$name)]} {
    set key $unit,$name
  }
  set delay $port_delay_max
  if {[info exists border_output($key)]} {
    set delay $border_output($key)
  }
  set_output_delay -clock clk_border -max $delay $port
}

# Port hold is timed against the clock pin of the register behind the output,
# at the corner of each check. The border clock has one latency for both
# corners (earliest fast arrival to latest slow arrival), so against it a
# fast-corner hold check waits for the slow corner's clock and needs buffers.
# An output fed from inputs alone takes a register of the unit, which the
# skew bound covers as well as any other.
set border_outputs {}
foreach port [all_outputs] {
  set name [get_name $port]
  regsub {\[\d+\]$} $name {} base
  set hold $port_delay_min
  if {[info exists border_output($unit,$base)] || [info exists border_output($unit,$name)]} {
    set hold [expr {-$border_hold_output}]
    lappend border_outputs $port
  }
  if {[info exists border_reference($name)]} {
    set pin [get_pins $border_reference($name)]
    set_output_delay -clock clk -min $hold -reference_pin $pin -add_delay $port
  } elseif {$border_reference_default ne ""} {
    set pin [get_pins $border_reference_default]
    set_output_delay -clock clk -min $hold -reference_pin $pin -add_delay $port
  } else {
    set_output_delay -clock clk_border -min $hold $port
  }
}

# A path from a border input straight to a border output is cut for hold.
# Its driver keeps 20 ps after its own clock and its receiver takes 40 ps
# before its own, which already covers the skew between those two units, so
# the path needs no delay. Timed here, it would be charged the skew bound a
# second time, and the border clock's span over both corners as well.
if {[llength $border_inputs] > 0 && [llength $border_outputs] > 0} {
  set_false_path -hold -from $border_inputs -to $border_outputs
}
