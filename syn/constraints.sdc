# one clock for every port and unit, 360 MHz
set clock_period 2778
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# ports
# The logic outside the block may take 30% of the period on either side of a port,
# and hold is met with no delay outside, so the minimum is 0.
set port_max [expr {0.3 * $clock_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $port_max $data_inputs
set_input_delay -clock clk_i -min 0 $data_inputs
set_output_delay -clock clk_i -max $port_max [all_outputs]
set_output_delay -clock clk_i -min 0 [all_outputs]

# The reset input is asynchronous and is synchronized inside the block.
set_false_path -from [get_ports rst_ni]
