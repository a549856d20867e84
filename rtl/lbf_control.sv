// Control: APB registers, configuration banks with commit and line sequencer.
module lbf_control
  import lbf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [31:0] prdata_o,
    output logic pslverr_o,
    input logic tx_fire_i,
    input logic [LINE_INDEX_W-1:0] tx_line_i,
    output logic [NUM_SLOTS-1:0] slot_valid_o,
    output lbf_desc_t desc_o[NUM_SLOTS],
    output logic [NUM_CHANNELS-1:0] dead_mask_o[NUM_SLOTS],
    output lbf_line_status_t status_o[NUM_SLOTS],
    output logic admit_valid_o,
    output logic [SLOT_W-1:0] admit_slot_o,
    output logic refuse_drop_o,
    input logic line_done_valid_i,
    input logic [SLOT_W-1:0] line_done_slot_i,
    input logic overrun_drop_i,
    input logic packer_idle_i,
    output lbf_point_t elem_o[NUM_BANKS][NUM_CHANNELS],
    output logic [APOD_W-1:0] apod_o[NUM_BANKS][APOD_TABLE_LEN],
    output logic [GAIN_W-1:0] gain_o[NUM_BANKS][GAIN_TABLE_LEN],
    output lbf_bank_regs_t bank_regs_o[NUM_BANKS],
    input logic coef_req_valid_i,
    input logic coef_req_bank_i,
    input logic [BIN_W-1:0] coef_req_bin_i,
    output lbf_coef_set_t coef_o,
    output logic signed [SAMPLE_W-1:0] lane_offset_o[NUM_CHANNELS],
    output logic [NUM_CHANNELS-1:0] live_dead_mask_o,
    output logic test_pattern_en_o,
    input logic strobe_error_i,
    input logic [NUM_CHANNELS-1:0] ramp_fail_i,
    input logic [15:0] ramp_errors_i[NUM_CHANNELS],
    input logic fe_status_valid_i,
    input logic [SLOT_W-1:0] fe_status_slot_i,
    input lbf_line_status_t fe_status_i,
    output logic irq_o
);

  // PLACEHOLDER
  assign pready_o = '0;
  assign prdata_o = '0;
  assign pslverr_o = '0;
  assign slot_valid_o = '0;
  assign desc_o = '{default: lbf_desc_t'('0)};
  assign dead_mask_o = '{default: '0};
  assign status_o = '{default: '0};
  assign admit_valid_o = '0;
  assign admit_slot_o = '0;
  assign refuse_drop_o = '0;
  assign elem_o = '{default: '0};
  assign apod_o = '{default: '0};
  assign gain_o = '{default: '0};
  assign bank_regs_o = '{default: '0};
  assign coef_o = '0;
  assign lane_offset_o = '{default: '0};
  assign live_dead_mask_o = '0;
  assign test_pattern_en_o = '0;
  assign irq_o = '0;

endmodule
