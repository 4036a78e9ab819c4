# Hash-join engine timing constraints, ASAP7 units (ps)

set clock_period 2500

# Budget of the logic outside the block, on each side of a port
set port_delay_max 500
set port_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# Data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n} -quiet]]
set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_delay_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]

# Reset
# The reset port gets the same delays as the data ports, so that a block whose
# reset is synchronous is timed on its data pins. Paths into asynchronous set
# and clear pins are cut until placement, because the reset net is unbuffered
# before then and its recovery time means nothing yet. At the top level the
# port reaches only the synchronizer's clear pins, which is asynchronous by
# design.
set reset_ports [get_ports rst_n -quiet]
if {[llength $reset_ports] > 0} {
  set_input_delay -clock clk -max $port_delay_max $reset_ports
  set_input_delay -clock clk -min $port_delay_min $reset_ports
}
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
