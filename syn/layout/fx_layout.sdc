# Forssa-IDX layout constraints, ASAP7 units (ps)

set clock_period 2500

# Budget of the logic outside the block, on each side of a port
set port_delay_max 500
set port_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# The neighbouring units run on the same clock tree. Their borders are timed
# against a virtual clock whose source latency the layout keeps equal to the
# arrival of clk at this unit's registers. Against clk itself, whose arrival at
# the ports is zero, every input would miss hold by the tree's insertion delay.
create_clock -name clk_border -period $clock_period

# Every input but the clock, the reset included, and every output. The paths
# into asynchronous set and clear pins are timed as well, once the clock tree
# and the reset's buffer tree are built.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_border -max $port_delay_max $inputs
set_input_delay -clock clk_border -min $port_delay_min $inputs
set_output_delay -clock clk_border -max $port_delay_max [all_outputs]
set_output_delay -clock clk_border -min $port_delay_min [all_outputs]
