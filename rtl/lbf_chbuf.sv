// Channel buffer: SRAM groups, row fetch and the 8-sample window per channel.
module lbf_chbuf
  import lbf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic sample_valid_i,
    input logic [PERIOD_W-1:0] sample_period_i,
    input logic signed [SAMPLE_W-1:0] sample_i[NUM_CHANNELS],
    input logic dg_fill_i,
    input logic dg_valid_i,
    input lbf_tag_t dg_tag_i,
    input logic [PERIOD_W-1:0] dg_base_i[NUM_CHANNELS],
    output logic cb_valid_o,
    output lbf_tag_t cb_tag_o,
    output logic signed [SAMPLE_W-1:0] cb_window_o[NUM_CHANNELS][WINDOW_LEN],
    output logic [NUM_CHANNELS-1:0] cb_miss_o
);

  // PLACEHOLDER
  assign cb_valid_o = '0;
  assign cb_tag_o = '0;
  assign cb_window_o = '{default: '0};
  assign cb_miss_o = '0;

endmodule
