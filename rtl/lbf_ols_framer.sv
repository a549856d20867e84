// Overlap-save framer: beam pairing, block slots, kept halves, discard and unpacking.
module lbf_ols_framer
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic [NUM_SLOTS-1:0] slot_valid_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic [CAS_K_W-1:0] grid_delay_i,
    input logic bf_valid_i,
    input lbf_tag_t bf_tag_i,
    input logic [NUM_BEAMS-1:0][SUM_W-1:0] bf_sum_i,
    output logic fft_valid_o,
    output lbf_blk_tag_t fft_tag_o,
    output lbf_cplx_pair_t fft_data_o,
    input logic ifft_valid_i,
    input lbf_blk_tag_t ifft_tag_i,
    input lbf_cplx_pair_t ifft_data_i,
    output logic rf_valid_o,
    output lbf_tag_t rf_tag_o,
    output logic [NUM_BEAMS-1:0][RF_W-1:0] rf_beam_o
);

  // INPUT SIDE
  lbf_ols_input u_input (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tb_i        (tb_i),
      .slot_valid_i(slot_valid_i),
      .desc_i      (desc_i),
      .grid_delay_i(grid_delay_i),
      .bf_valid_i  (bf_valid_i),
      .bf_tag_i    (bf_tag_i),
      .bf_sum_i    (bf_sum_i),
      .fft_valid_o (fft_valid_o),
      .fft_tag_o   (fft_tag_o),
      .fft_data_o  (fft_data_o)
  );

  // OUTPUT SIDE
  lbf_ols_output u_output (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tb_i        (tb_i),
      .desc_i      (desc_i),
      .ifft_valid_i(ifft_valid_i),
      .ifft_tag_i  (ifft_tag_i),
      .ifft_data_i (ifft_data_i),
      .rf_valid_o  (rf_valid_o),
      .rf_tag_o    (rf_tag_o),
      .rf_beam_o   (rf_beam_o)
  );

endmodule
