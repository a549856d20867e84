// Delay generator: line initializer and per channel-beam delay tracking.
module lbf_delaygen
  import lbf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic [NUM_SLOTS-1:0] slot_valid_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic admit_valid_i,
    input logic [SLOT_W-1:0] admit_slot_i,
    input lbf_point_t elem_i[NUM_BANKS][NUM_CHANNELS],
    input lbf_bank_regs_t bank_regs_i[NUM_BANKS],
    output logic dg_fill_o,
    output logic dg_valid_o,
    output lbf_tag_t dg_tag_o,
    output logic [PERIOD_W-1:0] dg_base_o[NUM_CHANNELS],
    output lbf_tap_sel_t dg_tap_o[NUM_CHANNELS][NUM_BEAMS],
    output logic dg_trk_fault_o
);

  // PLACEHOLDER
  assign dg_fill_o = '0;
  assign dg_valid_o = '0;
  assign dg_tag_o = '0;
  assign dg_base_o = '{default: '0};
  assign dg_tap_o = '{default: '0};
  assign dg_trk_fault_o = '0;

endmodule
