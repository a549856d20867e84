// Known-value checker of the four-state simulation, one instance for each LBF_ASSERT_KNOWN and
// LBF_ASSERT_KNOWN_IF of the RTL (rtl/lbf_assert.svh). At each rising edge at which rst_ni is
// high and was high at the previous edge, and cond_i is 1, sig_i must hold no X or Z bit. As in
// a concurrent assertion, the values are those before the edge, since every register of the
// netlist and of the macro models takes its new value in the nonblocking region. A cond_i or
// rst_ni that is unknown does not start a check.
`timescale 1ns / 1ps
package lbf_known_report;
  int unsigned checks = 0;  // checker instances in the model
  int unsigned failures = 0;  // failed edges of all instances
  string failed_names[$];  // instances that failed at least once
  int unsigned failed_edges[$];
  time failed_first[$];

  function void add_check();
    checks = checks + 1;
  endfunction

  // Returns the instance's index in the failed lists, given -1 at its first failure.
  function int add_failure(input int index, input string name, input time at);
    failures = failures + 1;
    if (index >= 0) begin
      failed_edges[index] = failed_edges[index] + 1;
      return index;
    end
    failed_names.push_back(name);
    failed_edges.push_back(1);
    failed_first.push_back(at);
    return failed_names.size() - 1;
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
  int index = -1;

  import lbf_known_report::*;

  initial add_check();

  always @(posedge clk_i) begin
    if (armed_q && rst_ni === 1'b1 && cond_i === 1'b1 && $isunknown(sig_i)) begin
      index = add_failure(index, $sformatf("%m"), $time);
      failures = failures + 1;
      if (failures <= 3) $display("ERROR known-value check %m: %b at %0t", sig_i, $time);
    end
    armed_q <= rst_ni === 1'b1;
  end

endmodule
