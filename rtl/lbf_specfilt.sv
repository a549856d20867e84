// Partitioned spectral filter: frequency-domain delay line and per-bin complex FIR.
module lbf_specfilt
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic in_valid_i,
    input lbf_blk_tag_t in_tag_i,
    input lbf_cplx_pair_t in_data_i,
    output logic coef_req_valid_o,
    output logic coef_req_bank_o,
    output logic [BIN_W-1:0] coef_req_bin_o,
    input lbf_coef_set_t coef_i,
    output logic out_valid_o,
    output lbf_blk_tag_t out_tag_o,
    output lbf_cplx_pair_t out_data_o
);

  // PLACEHOLDER
  assign coef_req_valid_o = '0;
  assign coef_req_bank_o = '0;
  assign coef_req_bin_o = '0;
  assign out_valid_o = '0;
  assign out_tag_o = '0;
  assign out_data_o = '0;

endmodule
