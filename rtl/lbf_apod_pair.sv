// Aperture recursion and window lookup for two beams of one channel.
module lbf_apod_pair
  import lbf_pkg::*;
  import lbf_apod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic tick_i,
    input logic step_i,
    input logic [AP_RES_W-1:0] width_i,
    input logic [AP_SLOPE_W-1:0] slope_i,
    input logic load_i,
    input lbf_ap_state_t load_state_i[2],
    input logic present_i,
    input logic [APOD_W-1:0] table_i[APOD_TABLE_LEN],
    input logic uniform_i,
    input logic dead_i,
    output logic [APOD_W-1:0] weight_o[2],
    output logic [1:0] active_o
);

  `include "lbf_assert.svh"

  localparam int unsigned CALC_W = AP_RES_W + 3;
  localparam logic [APOD_W-1:0] UNIT_WEIGHT = APOD_W'(1 << (APOD_W - 1));

  lbf_ap_state_t state_q[2];

  // STEP
  // The first beam steps in the tick cycle, the second in the other cycle.
  lbf_ap_state_t current;
  lbf_ap_state_t next;
  logic at_edge;
  logic signed [CALC_W-1:0] beyond;
  logic signed [CALC_W-1:0] keep;
  logic signed [CALC_W-1:0] drop_one;
  logic signed [CALC_W-1:0] drop_two;
  logic stay_outside;

  assign current = state_q[!tick_i];

  always_comb begin
    at_edge = current.index == AP_EDGE;
    beyond = signed'(CALC_W'(current.residual)) - signed'(CALC_W'(slope_i));
    stay_outside = at_edge && beyond > 0;
    if (at_edge) keep = beyond <<< 6;
    else keep = signed'(CALC_W'(current.residual)) - signed'(CALC_W'(current.scaled));
    drop_one = keep + signed'(CALC_W'(width_i));
    drop_two = keep + signed'(CALC_W'(width_i) << 1);

    next = current;
    if (stay_outside) begin
      next.residual = AP_RES_W'(beyond);
    end else if (keep >= 0) begin
      next.residual = AP_RES_W'(keep);
    end else if (drop_one >= 0) begin
      next.residual = AP_RES_W'(drop_one);
      next.scaled = current.scaled - AP_SCALED_W'(slope_i);
      next.index = current.index - 1'b1;
    end else begin
      next.residual = AP_RES_W'(drop_two);
      next.scaled = current.scaled - (AP_SCALED_W'(slope_i) << 1);
      next.index = current.index - 7'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) state_q <= load_state_i;
    else if (step_i) state_q[!tick_i] <= next;
  end

  // LOOKUP
  // One multiplexer serves both beams: the second beam in the tick cycle into a holding
  // register, the first in the other cycle, so both weights change together.
  logic [AP_INDEX_W-1:0] looked_index;
  logic [AP_RES_W-1:0] looked_residual;
  logic in_aperture;
  logic active;
  logic [APOD_W-1:0] entry;
  logic [APOD_W-1:0] weight;

  assign looked_index = state_q[tick_i].index;
  assign looked_residual = state_q[tick_i].residual;

  always_comb begin
    in_aperture = !(looked_index == AP_EDGE && looked_residual != '0);
    active = in_aperture && !dead_i;
    entry = table_i[looked_index[6]?APOD_INDEX_W'(APOD_TABLE_LEN-1) : looked_index[5:0]];
    if (!active) weight = '0;
    else if (uniform_i) weight = UNIT_WEIGHT;
    else weight = entry;
  end

  logic [APOD_W-1:0] hold_weight_q;
  logic hold_active_q;

  always_ff @(posedge clk_i) begin
    if (tick_i) begin
      hold_weight_q <= weight;
      hold_active_q <= active;
    end else if (present_i) begin
      weight_o[0] <= weight;
      weight_o[1] <= hold_weight_q;
      active_o <= {hold_active_q, active};
    end
  end

  // ASSERTIONS
  `LBF_ASSERT(a_drop_at_most_two, step_i && !stay_outside && drop_one < 0 |-> drop_two >= 0)
  `LBF_ASSERT(a_residual_below_width, step_i && next.index != AP_EDGE |-> next.residual < width_i)

endmodule
