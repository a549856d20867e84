// 256-point two-parallel radix-2^2 feedforward FFT.
module lbf_fft
  import lbf_pkg::*;
#(
    parameter bit INVERSE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input lbf_blk_tag_t in_tag_i,
    input lbf_cplx_pair_t in_data_i,
    output logic out_valid_o,
    output lbf_blk_tag_t out_tag_o,
    output lbf_cplx_pair_t out_data_o
);

  // PLACEHOLDER
  assign out_valid_o = '0;
  assign out_tag_o = '0;
  assign out_data_o = '0;

endmodule
