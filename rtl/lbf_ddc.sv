// Depth gain, NCO mixing and halfband decimation to I/Q.
module lbf_ddc
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input lbf_bank_regs_t bank_regs_i[NUM_BANKS],
    input logic [GAIN_W-1:0] gain_i[NUM_BANKS][GAIN_TABLE_LEN],
    input logic rf_valid_i,
    input lbf_tag_t rf_tag_i,
    input logic [NUM_BEAMS-1:0][RF_W-1:0] rf_beam_i,
    output logic iq_valid_o,
    output lbf_tag_t iq_tag_o,
    output lbf_iq_t [NUM_BEAMS-1:0] iq_o,
    output logic iq_sat_o
);

  // PLACEHOLDER
  assign iq_valid_o = '0;
  assign iq_tag_o = '0;
  assign iq_o = '0;
  assign iq_sat_o = '0;

endmodule
