`ifndef HAL_ASSERT_SVH
`define HAL_ASSERT_SVH

`ifndef SYNTHESIS

`define HAL_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error(`"assertion name failed`");

`define HAL_ASSERT(name, prop) \
  `HAL_ASSERT_CLK(name, prop, clk_i, rst_ni)

`define HAL_ASSERT_KNOWN(name, sig) \
  `HAL_ASSERT_CLK(name, !$isunknown(sig), clk_i, rst_ni)

`define HAL_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) \
    else $fatal(1, `"parameter check name failed`"); \
  end

`define HAL_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define HAL_ASSERT_CLK(name, prop, clk, rst_n)
`define HAL_ASSERT(name, prop)
`define HAL_ASSERT_KNOWN(name, sig)
`define HAL_ASSERT_INIT(name, expr)
`define HAL_COVER(name, prop)

`endif

`endif
