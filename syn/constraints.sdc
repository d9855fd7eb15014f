# one clock for every port and unit, 360 MHz
set clock_period 2778
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# ports
# The logic outside the block may take 30% of the period on either side of a port.
set port_max [expr {0.3 * $clock_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $port_max $data_inputs
set_output_delay -clock clk_i -max $port_max [all_outputs]
set_output_delay -clock clk_i -min 0 [all_outputs]

# Every input is driven by a register of another unit on the same clock tree,
# so input hold is timed from a virtual clock that reaches that register after
# the clock port. The estimate is a tree insertion delay of 600 ps less 200 ps of
# skew between units at WC, and 0.6 of that at BC, where the tree is faster.
# The timer reads one constraint set for both corners, and a clock latency has
# no corner of its own, so the BC value of 240 ps is used at both. Input hold at
# WC is then timed against an earlier launch than the chip has, which is
# pessimistic. The source latency stays when the clocks are propagated.
set sender_latency 240
create_clock -name clk_sender -period $clock_period
set_clock_latency -source $sender_latency [get_clocks clk_sender]
set_input_delay -clock clk_sender -min 0 -add_delay $data_inputs

# The reset input is asynchronous and is synchronized inside the block.
set_false_path -from [get_ports rst_ni]
