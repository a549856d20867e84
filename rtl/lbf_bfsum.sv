// Fractional-delay interpolation, apodization and the four beam adder trees.
module lbf_bfsum
  import lbf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic cb_valid_i,
    input lbf_tag_t cb_tag_i,
    input logic signed [SAMPLE_W-1:0] cb_window_i[NUM_CHANNELS][WINDOW_LEN],
    input logic [NUM_CHANNELS-1:0] cb_miss_i,
    input logic dg_valid_i,
    input lbf_tag_t dg_tag_i,
    input lbf_tap_sel_t dg_tap_i[NUM_CHANNELS][NUM_BEAMS],
    input logic dg_trk_fault_i,
    input logic ap_valid_i,
    input lbf_tag_t ap_tag_i,
    input logic [APOD_W-1:0] ap_weight_i[NUM_CHANNELS][NUM_BEAMS],
    input logic [NUM_BEAMS-1:0] ap_active_i[NUM_CHANNELS],
    output logic bf_valid_o,
    output lbf_tag_t bf_tag_o,
    output logic [NUM_BEAMS-1:0][SUM_W-1:0] bf_sum_o,
    output logic fe_status_valid_o,
    output logic [SLOT_W-1:0] fe_status_slot_o,
    output lbf_line_status_t fe_status_o
);

  // PLACEHOLDER
  assign bf_valid_o = '0;
  assign bf_tag_o = '0;
  assign bf_sum_o = '0;
  assign fe_status_valid_o = '0;
  assign fe_status_slot_o = '0;
  assign fe_status_o = '0;

endmodule
