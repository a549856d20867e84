// Bit-reversed to natural bin-pair reorder ahead of the inverse FFT.
module lbf_pair_reorder
  import lbf_pkg::*;
(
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
