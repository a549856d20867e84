// Aperture and apodization weights per channel-beam.
module lbf_apod
  import lbf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic [NUM_SLOTS-1:0] slot_valid_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic [NUM_CHANNELS-1:0] dead_mask_i[NUM_SLOTS],
    input logic admit_valid_i,
    input logic [SLOT_W-1:0] admit_slot_i,
    input lbf_point_t elem_i[NUM_BANKS][NUM_CHANNELS],
    input logic [APOD_W-1:0] apod_i[NUM_BANKS][APOD_TABLE_LEN],
    input lbf_bank_regs_t bank_regs_i[NUM_BANKS],
    output logic ap_valid_o,
    output lbf_tag_t ap_tag_o,
    output logic [APOD_W-1:0] ap_weight_o[NUM_CHANNELS][NUM_BEAMS],
    output logic [NUM_BEAMS-1:0] ap_active_o[NUM_CHANNELS]
);

  // PLACEHOLDER
  assign ap_valid_o = '0;
  assign ap_tag_o = '0;
  assign ap_weight_o = '{default: '0};
  assign ap_active_o = '{default: '0};

endmodule
