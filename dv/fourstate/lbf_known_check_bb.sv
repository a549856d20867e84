// Interface of the known-value checker for the Yosys step of the four-state build: the
// netlist keeps each check of the RTL as an instance of this black box.
(* blackbox *)
module lbf_known_check #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             cond_i,
    input logic [WIDTH-1:0] sig_i
);
endmodule
