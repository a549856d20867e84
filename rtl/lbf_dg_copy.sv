// Copy of the line and step registers that one group of eight channels reads.
module lbf_dg_copy
  import lbf_pkg::*;
  import lbf_delaygen_pkg::*;
#(
    parameter int unsigned PATHS = 16  // tracker datapaths of the group
) (
    input logic clk_i,
    input logic rst_ni,
    input logic step_i,  // next values, as the unit's registers load them
    input logic load_i,
    input logic seed_i,
    input logic advance_i,
    input logic [RES_W-1:0] depth_term_i,
    input logic signed [DELAY_W-1:0] delay_term_i,
    input logic signed [DELAY_W-1:0] next_delay_term_i,
    input logic [BASE_W-1:0] base_term_i,
    input logic [PATHS-1:0] write_i,  // start state write, one enable per tracker
    input lbf_dg_state_t write_state_i[2],
    output logic step_o,
    output logic load_o,
    output logic seed_o,
    output logic advance_o,
    output logic [RES_W-1:0] depth_term_o,
    output logic signed [DELAY_W-1:0] delay_term_o,
    output logic signed [DELAY_W-1:0] next_delay_term_o,
    output logic [BASE_W-1:0] base_term_o,
    output logic [PATHS-1:0] write_o,
    output lbf_dg_state_t write_state_o[2]
);

  `include "lbf_assert.svh"

  // Every group loads the same next values and resets to the same state as the unit's
  // registers, so each copy equals them in every cycle. The copies sit in their own module
  // so that synthesis keeps them apart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_o <= 1'b0;
      load_o <= 1'b0;
      seed_o <= 1'b0;
      advance_o <= 1'b0;
      depth_term_o <= '0;
      delay_term_o <= '0;
      next_delay_term_o <= '0;
      base_term_o <= '0;
      write_o <= '0;
      write_state_o <= '{default: '0};
    end else begin
      step_o <= step_i;
      load_o <= load_i;
      seed_o <= seed_i;
      advance_o <= advance_i;
      depth_term_o <= depth_term_i;
      delay_term_o <= delay_term_i;
      next_delay_term_o <= next_delay_term_i;
      base_term_o <= base_term_i;
      write_o <= write_i;
      write_state_o <= write_state_i;
    end
  end

  // ASSERTIONS
  `LBF_ASSERT(a_one_write, $onehot0(write_o))
  `LBF_ASSERT_KNOWN(a_write_known, write_o)

endmodule
