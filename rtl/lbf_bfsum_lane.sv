// Interpolator and weight multiplier shared by two beams of one channel.
module lbf_bfsum_lane
  import lbf_pkg::*;
  import lbf_interp_coef_pkg::*;
#(
    parameter int unsigned CONTRIB_W = 20
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tick_i,
    input logic signed [SAMPLE_W-1:0] window_i[WINDOW_LEN],
    input lbf_tap_sel_t tap_i,
    input logic miss_i,
    input logic [APOD_W-1:0] weight_i,
    output logic signed [CONTRIB_W-1:0] first_o,
    output logic signed [CONTRIB_W-1:0] second_o
);

  `include "lbf_assert.svh"

  localparam int unsigned PRODUCT_W = SAMPLE_W + INTERP_COEF_W;
  localparam int unsigned ACC_W = PRODUCT_W + 2;
  localparam int unsigned INTERP_FRAC = 3;  // interpolated sample in 1/8 code
  localparam int unsigned INTERP_SHIFT = INTERP_COEF_FRAC - INTERP_FRAC;
  localparam int unsigned INTERP_W = 16;
  localparam int unsigned SCALED_W = INTERP_W + APOD_W;
  localparam int unsigned WEIGHT_SHIFT = 12;
  localparam int unsigned TAP_INDEX_W = $clog2(WINDOW_LEN);

  // TAPS AND INTERPOLATION
  logic signed [ACC_W-1:0] interp_sum;

  always_comb begin
    interp_sum = ACC_W'(signed'(1 << (INTERP_SHIFT - 1)));
    for (int k = 0; k < TAPS; k++) begin
      interp_sum += ACC_W'(window_i[TAP_INDEX_W'(tap_i.offset+TAP_INDEX_W'(k))] *
                           INTERP_COEF[tap_i.phase][k]);
    end
  end

  logic signed [INTERP_W-1:0] interp_q;
  logic [APOD_W-1:0] weight_q;
  logic mute_q;

  always_ff @(posedge clk_i) begin
    interp_q <= interp_sum[INTERP_SHIFT+:INTERP_W];
    weight_q <= weight_i;
    mute_q   <= tap_i.mute || miss_i;
  end

  // WEIGHT
  logic signed [ SCALED_W-1:0] scaled;
  logic signed [CONTRIB_W-1:0] contrib;

  always_comb begin
    scaled  = SCALED_W'(interp_q * signed'({1'b0, weight_q})) + SCALED_W'(1 << (WEIGHT_SHIFT - 1));
    contrib = scaled[WEIGHT_SHIFT+:CONTRIB_W];
  end

  // Rounded-off fractions, and sign copies that the value range never uses
  logic unused_bits;
  assign unused_bits = ^{
    interp_sum[ACC_W-1:INTERP_SHIFT+INTERP_W],
    interp_sum[INTERP_SHIFT-1:0],
    scaled[WEIGHT_SHIFT-1:0]
  };

  // First beam in the tick cycle, so its weight product is ready in the second cycle.
  always_ff @(posedge clk_i) begin
    if (!tick_i) first_o <= mute_q ? '0 : contrib;
    else second_o <= mute_q ? '0 : contrib;
  end

  // ASSERTIONS
  // The tree widths rely on these bounds. The data registers are not reset, so each check
  // starts once its register holds a computed value. The second beam's register loads only
  // in tick cycles, so it is checked after each tick.
  localparam logic signed [INTERP_W-1:0] INTERP_MAX = INTERP_W'(20480);
  localparam logic signed [CONTRIB_W-1:0] CONTRIB_MAX = CONTRIB_W'(327675);

  `LBF_ASSERT(a_interp_in_range, ##2 (interp_q >= -INTERP_MAX && interp_q <= INTERP_MAX))
  `LBF_ASSERT(a_first_in_range, ##4 (first_o >= -CONTRIB_MAX && first_o <= CONTRIB_MAX))
  `LBF_ASSERT(a_second_in_range, tick_i |=> (second_o >= -CONTRIB_MAX && second_o <= CONTRIB_MAX))

endmodule
