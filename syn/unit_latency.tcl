# From the clock tree on, the ports between units count from the expected
# insertion delay of a unit's tree at WC, 600 ps less 200 ps of skew between
# units. Every unit gets the same value, so what one unit's output gains, the
# input of the receiving unit loses.
set_clock_latency -source 400 [get_clocks clk_unit]
