// Assertion macros for every Kagu-SCL module
`ifndef KSC_ASSERT_SVH
`define KSC_ASSERT_SVH

`ifndef SYNTHESIS

// Checks stay off while the reset is asserted or still unknown at time zero.
`define KSC_ASSERT_CLK(name, expr, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff ((rst_n) !== 1'b1) (expr)) \
  else $error("%m: assertion %s failed", `"name`");

`define KSC_ASSERT(name, expr) \
  `KSC_ASSERT_CLK(name, expr, clk_i, rst_ni)

`define KSC_ASSUME_CLK(name, expr, clk, rst_n) \
  name : assume property (@(posedge clk) disable iff ((rst_n) !== 1'b1) (expr)) \
  else $error("%m: assumption %s failed", `"name`");

`define KSC_ASSUME(name, expr) \
  `KSC_ASSUME_CLK(name, expr, clk_i, rst_ni)

`define KSC_COVER_CLK(name, expr, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff ((rst_n) !== 1'b1) (expr));

`define KSC_COVER(name, expr) \
  `KSC_COVER_CLK(name, expr, clk_i, rst_ni)

`define KSC_ASSERT_KNOWN(name, sig) \
  `KSC_ASSERT_CLK(name, !$isunknown(sig), clk_i, rst_ni)

`define KSC_ASSERT_KNOWN_CLK(name, sig, clk, rst_n) \
  `KSC_ASSERT_CLK(name, !$isunknown(sig), clk, rst_n)

`else

`define KSC_ASSERT_CLK(name, expr, clk, rst_n)
`define KSC_ASSERT(name, expr)
`define KSC_ASSUME_CLK(name, expr, clk, rst_n)
`define KSC_ASSUME(name, expr)
`define KSC_COVER_CLK(name, expr, clk, rst_n)
`define KSC_COVER(name, expr)
`define KSC_ASSERT_KNOWN(name, sig)
`define KSC_ASSERT_KNOWN_CLK(name, sig, clk, rst_n)

`endif

`endif
