// Line initializer of the aperture unit: axis distance and start index of every channel-beam.
module lbf_apod_init
  import lbf_pkg::*;
  import lbf_apod_pkg::*;
  import lbf_delaygen_pkg::selftest_element;
  import lbf_delaygen_pkg::SELFTEST_GROUP_W;
#(
    parameter int unsigned NUM_CHANNELS = 128,
    localparam int unsigned PAIR_W = $clog2(2 * NUM_CHANNELS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic selftest_i,
    input lbf_point_t elem_i[NUM_CHANNELS],
    input lbf_beam_geom_t [NUM_BEAMS-1:0] beam_i,
    input logic [AP_RES_W-1:0] width_i,
    input logic [AP_SLOPE_W-1:0] slope_i,
    output logic busy_o,
    output logic write_o,
    output logic [PAIR_W-1:0] write_pair_o,
    output lbf_ap_state_t write_state_o[2]
);

  `include "lbf_assert.svh"

  localparam int unsigned NUM_PAIRS = 2 * NUM_CHANNELS;
  localparam int unsigned DIFF_W = POS_W + 1;
  localparam int unsigned SCALED_DIST_W = AP_RES_W + 6;  // 64 H
  localparam int unsigned QUOTIENT_BITS = 6;
  localparam int unsigned ROUND_SHIFT = 9;  // 2^-24 to 2^-15 sample
  localparam int unsigned DIR_SHIFT = DIR_FRAC - 20;  // directions are used to 2^-20
  localparam int unsigned SHORT_DIR_W = DIR_W - DIR_SHIFT;

  // ISSUE
  logic [PAIR_W-1:0] pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= 1'b0;
      pair_q <= '0;
    end else if (start_i) begin
      busy_o <= 1'b1;
      pair_q <= '0;
    end else if (busy_o) begin
      busy_o <= pair_q != PAIR_W'(NUM_PAIRS - 1);
      pair_q <= pair_q + 1'b1;
    end
  end

  // STAGE 1: DIFFERENCES
  logic s1_valid_q;
  logic [PAIR_W-1:0] s1_pair_q;
  logic signed [DIFF_W-1:0] s1_dx_q[2];
  logic signed [DIFF_W-1:0] s1_dz_q[2];
  logic signed [SHORT_DIR_W-1:0] s1_sin_q[2];
  logic signed [SHORT_DIR_W-1:0] s1_cos_q[2];
  logic [$clog2(NUM_CHANNELS)-1:0] channel;
  lbf_point_t element;

  assign channel = pair_q[PAIR_W-1:1];

  assign element = selftest_i ? selftest_element(SELFTEST_GROUP_W'(channel)) : elem_i[channel];

  always_ff @(posedge clk_i) begin
    s1_pair_q <= pair_q;
    for (int j = 0; j < 2; j++) begin
      s1_dx_q[j]  <= DIFF_W'(element.x) - DIFF_W'(beam_i[2*pair_q[0]+j].origin.x);
      s1_dz_q[j]  <= DIFF_W'(element.z) - DIFF_W'(beam_i[2*pair_q[0]+j].origin.z);
      s1_sin_q[j] <= SHORT_DIR_W'(signed'(beam_i[2*pair_q[0]+j].sin_theta) >>> DIR_SHIFT);
      s1_cos_q[j] <= SHORT_DIR_W'(signed'(beam_i[2*pair_q[0]+j].cos_theta) >>> DIR_SHIFT);
    end
  end

  // STAGE 2: CROSS PRODUCT
  logic s2_valid_q;
  logic [PAIR_W-1:0] s2_pair_q;
  logic signed [AP_DIST_W-1:0] s2_cross_q[2];

  always_ff @(posedge clk_i) begin
    s2_pair_q <= s1_pair_q;
    for (int j = 0; j < 2; j++) begin
      s2_cross_q[j] <= AP_DIST_W'(s1_cos_q[j] * s1_dx_q[j]) - AP_DIST_W'(s1_sin_q[j] * s1_dz_q[j]);
    end
  end

  // STAGE 3: ROUNDED DISTANCE AND EDGE TEST
  logic s3_valid_q;
  logic [PAIR_W-1:0] s3_pair_q;
  logic [SCALED_DIST_W-1:0] s3_rem_q[2];
  logic [1:0] s3_outside_q;
  logic [AP_DIST_W-1:0] magnitude[2];
  logic [AP_RES_W-1:0] distance[2];

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      magnitude[j] = s2_cross_q[j] < 0 ? AP_DIST_W'(-s2_cross_q[j]) : AP_DIST_W'(s2_cross_q[j]);
      magnitude[j] = magnitude[j] + AP_DIST_W'(1 << (ROUND_SHIFT - 1));
      distance[j]  = magnitude[j][ROUND_SHIFT+:AP_RES_W];
    end
  end

  always_ff @(posedge clk_i) begin
    s3_pair_q <= s2_pair_q;
    for (int j = 0; j < 2; j++) begin
      s3_outside_q[j] <= distance[j] >= width_i;
      if (distance[j] >= width_i) s3_rem_q[j] <= SCALED_DIST_W'(distance[j] - width_i);
      else s3_rem_q[j] <= SCALED_DIST_W'(distance[j]) << 6;
    end
  end

  // STAGES 4 TO 9: START INDEX
  // Restoring quotient floor(64 H / W0), one bit per stage, with k A built alongside.
  logic div_valid_q[QUOTIENT_BITS+1];
  logic [PAIR_W-1:0] div_pair_q[QUOTIENT_BITS+1];
  logic [SCALED_DIST_W-1:0] div_rem_q[QUOTIENT_BITS+1][2];
  logic [QUOTIENT_BITS-1:0] div_index_q[QUOTIENT_BITS+1][2];
  logic [AP_SCALED_W-1:0] div_scaled_q[QUOTIENT_BITS+1][2];
  logic [1:0] div_outside_q[QUOTIENT_BITS+1];

  assign div_valid_q[0] = s3_valid_q;
  assign div_pair_q[0] = s3_pair_q;
  assign div_rem_q[0] = s3_rem_q;
  assign div_index_q[0] = '{default: '0};
  assign div_scaled_q[0] = '{default: '0};
  assign div_outside_q[0] = s3_outside_q;

  for (genvar stage = 0; stage < QUOTIENT_BITS; stage++) begin : gen_divide
    localparam int unsigned BIT = QUOTIENT_BITS - 1 - stage;

    logic [SCALED_DIST_W-1:0] divisor;
    assign divisor = SCALED_DIST_W'(width_i) << BIT;

    always_ff @(posedge clk_i) begin
      div_pair_q[stage+1] <= div_pair_q[stage];
      div_outside_q[stage+1] <= div_outside_q[stage];
      for (int j = 0; j < 2; j++) begin
        div_rem_q[stage+1][j] <= div_rem_q[stage][j];
        div_index_q[stage+1][j] <= div_index_q[stage][j];
        div_scaled_q[stage+1][j] <= div_scaled_q[stage][j];
        if (!div_outside_q[stage][j] && div_rem_q[stage][j] >= divisor) begin
          div_rem_q[stage+1][j] <= div_rem_q[stage][j] - divisor;
          div_index_q[stage+1][j][BIT] <= 1'b1;
          div_scaled_q[stage+1][j] <= div_scaled_q[stage][j] + (AP_SCALED_W'(slope_i) << BIT);
        end
      end
    end
  end

  // STAGE 10: START STATE
  always_ff @(posedge clk_i) begin
    write_pair_o <= div_pair_q[QUOTIENT_BITS];
    for (int j = 0; j < 2; j++) begin
      write_state_o[j].residual <= AP_RES_W'(div_rem_q[QUOTIENT_BITS][j]);
      if (div_outside_q[QUOTIENT_BITS][j]) begin
        write_state_o[j].index  <= AP_EDGE;
        write_state_o[j].scaled <= AP_SCALED_W'(slope_i) << 6;
      end else begin
        write_state_o[j].index  <= AP_INDEX_W'(div_index_q[QUOTIENT_BITS][j]);
        write_state_o[j].scaled <= div_scaled_q[QUOTIENT_BITS][j];
      end
    end
  end

  // VALID CHAIN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      for (int stage = 1; stage <= QUOTIENT_BITS; stage++) div_valid_q[stage] <= 1'b0;
      write_o <= 1'b0;
    end else begin
      s1_valid_q <= busy_o;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      for (int stage = 1; stage <= QUOTIENT_BITS; stage++) begin
        div_valid_q[stage] <= div_valid_q[stage-1];
      end
      write_o <= div_valid_q[QUOTIENT_BITS];
    end
  end

  `LBF_ASSERT(a_no_restart, start_i |-> !busy_o)

endmodule
