// Output packer: packets, output FIFO and overrun handling.
module lbf_packer
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input lbf_line_status_t status_i[NUM_SLOTS],
    input logic iq_valid_i,
    input lbf_tag_t iq_tag_i,
    input lbf_iq_t [NUM_BEAMS-1:0] iq_i,
    input logic iq_sat_i,
    input logic refuse_drop_i,
    output logic line_done_valid_o,
    output logic [SLOT_W-1:0] line_done_slot_o,
    output logic overrun_drop_o,
    output logic idle_o,
    output logic [AXIS_W-1:0] m_axis_tdata_o,
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic m_axis_tlast_o,
    output logic m_axis_tuser_o
);

  // PLACEHOLDER
  assign line_done_valid_o = '0;
  assign line_done_slot_o = '0;
  assign overrun_drop_o = '0;
  assign idle_o = '0;
  assign m_axis_tdata_o = '0;
  assign m_axis_tvalid_o = '0;
  assign m_axis_tlast_o = '0;
  assign m_axis_tuser_o = '0;

endmodule
