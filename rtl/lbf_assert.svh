// Assertion macros shared by every module.
//
// A known-value check, LBF_ASSERT_KNOWN(name, sig) or LBF_ASSERT_KNOWN_IF(name, cond, sig),
// requires sig to hold no unknown bit at every rising edge at which cond holds and rst_n has
// been high since the previous rising edge, so it starts at the second edge after reset. It is
// meant for a four-state simulator. A check of data names in cond the cycles in which the
// data have been computed; a RAM word or a datapath register that no cycle has written is
// unknown there, and legal.
//
// The four-state build (SYNTHESIS and LBF_KNOWN_CHECKS defined, dv/fourstate/) keeps only the
// known-value checks, each as an lbf_known_check instance that the netlist carries to the
// simulator, and leaves every other check out.
`ifndef LBF_ASSERT_SVH
`define LBF_ASSERT_SVH

// Registers and functions that only checks read are built wherever the checks are evaluated.
`ifndef SYNTHESIS
`define LBF_CHECK_LOGIC
`elsif LBF_KNOWN_CHECKS
`define LBF_CHECK_LOGIC
`endif

`ifndef SYNTHESIS
// Concurrent assertion on the rising clock, disabled in reset.
`define LBF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

// Cover point on the rising clock, disabled in reset.
`define LBF_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

// Known value in every cycle out of reset.
`define LBF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `LBF_ASSERT(name, ##1 !$isunknown(sig), clk, rst_n)

// Known value in the cycles in which cond holds.
`define LBF_ASSERT_KNOWN_IF(name, cond, sig, clk = clk_i, rst_n = rst_ni) \
  `LBF_ASSERT(name, ##1 (cond) |-> !$isunknown(sig), clk, rst_n)
`elsif LBF_KNOWN_CHECKS
`define LBF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define LBF_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define LBF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `LBF_ASSERT_KNOWN_IF(name, 1'b1, sig, clk, rst_n)
`define LBF_ASSERT_KNOWN_IF(name, cond, sig, clk = clk_i, rst_n = rst_ni) \
  (* keep *) lbf_known_check #(.WIDTH($bits(sig))) name ( \
      .clk_i(clk), .rst_ni(rst_n), .cond_i(cond), .sig_i(sig));
`else
`define LBF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define LBF_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define LBF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define LBF_ASSERT_KNOWN_IF(name, cond, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
