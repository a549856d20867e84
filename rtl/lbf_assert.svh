// Assertion macros shared by every module.
`ifndef LBF_ASSERT_SVH
`define LBF_ASSERT_SVH

`ifndef SYNTHESIS
// Concurrent assertion on the rising clock, disabled in reset.
`define LBF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

// Cover point on the rising clock, disabled in reset.
`define LBF_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

// Known value out of reset.
`define LBF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `LBF_ASSERT(name, !$isunknown(sig), clk, rst_n)
`else
`define LBF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define LBF_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define LBF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
