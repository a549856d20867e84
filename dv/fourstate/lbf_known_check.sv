// Known-value checker of the four-state simulation, one instance for each LBF_ASSERT_KNOWN and
// LBF_ASSERT_KNOWN_IF of the RTL (rtl/lbf_assert.svh). At each rising edge at which rst_ni is
// high and was high at the previous edge, and cond_i is 1, sig_i must hold no X or Z bit. As in
// a concurrent assertion, the values are those before the edge, since every register of the
// netlist and of the macro models takes its new value in the nonblocking region. A cond_i or
// rst_ni that is unknown does not start a check.
`timescale 1ns / 1ps
package lbf_known_report;
  int unsigned checks = 0;  // checker instances in the model
  int unsigned failed = 0;  // instances that failed at least once
  int unsigned failures = 0;  // failed edges of all instances

  function void add_check();
    checks = checks + 1;
  endfunction

  function void add_failure(input bit first);
    if (first) failed = failed + 1;
    failures = failures + 1;
  endfunction
endpackage

module lbf_known_check #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             cond_i,
    input logic [WIDTH-1:0] sig_i
);

  logic armed_q = 1'b0;
  int unsigned failures = 0;

  import lbf_known_report::*;

  initial add_check();

  always @(posedge clk_i) begin
    if (armed_q && rst_ni === 1'b1 && cond_i === 1'b1 && $isunknown(sig_i)) begin
      add_failure(failures == 0);
      failures = failures + 1;
      if (failures <= 3) $display("ERROR known-value check %m: %b at %0t", sig_i, $time);
    end
    armed_q <= rst_ni === 1'b1;
  end

endmodule
