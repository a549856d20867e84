// Line initializer: start state of every channel-beam from two integer square roots.
module lbf_dg_init
  import lbf_pkg::*;
  import lbf_delaygen_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128,
    localparam int unsigned PATH_W = $clog2(2 * NUM_CHANNELS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input lbf_bank_e bank_i,
    input lbf_beam_geom_t [NUM_BEAMS-1:0] beam_i,
    input logic [DEPTH_W-1:0] depth_i,
    input logic signed [DELAY_W-1:0] delay_term_i,  // T + 8 R0
    input lbf_point_t elem_i[NUM_BANKS][NUM_CHANNELS],
    output logic busy_o,
    output logic write_valid_o,
    output logic [PATH_W-1:0] write_index_o,
    output lbf_dg_state_t write_state_o[2],
    output logic write_fault_o,
    output logic write_valid_next_o,  // next values of the write registers, for copies
    output logic [PATH_W-1:0] write_index_next_o,
    output lbf_dg_state_t write_state_next_o[2]
);

  `include "lbf_assert.svh"

  localparam int unsigned COUNT = 2 * NUM_CHANNELS;
  localparam int unsigned ROOT_STAGES = SQRT_W / 2;
  localparam int unsigned SQUARE_W = 2 * DIFF_W;
  localparam int unsigned PRODUCT_W = DIFF_W + DIR_W;
  localparam int unsigned PROJECTION_SHIFT = DIR_FRAC - 8;  // W to P
  localparam int unsigned DEPTH_SQ_W = 2 * DEPTH_W + 10;
  localparam int unsigned WIDE_W = RADICAND_W + 1;

  // SEQUENCE
  logic running_q;
  logic [PATH_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      count_q   <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      count_q   <= '0;
    end else if (running_q) begin
      count_q <= count_q + 1'b1;
      if (count_q == PATH_W'(COUNT - 1)) running_q <= 1'b0;
    end
  end

  // LINE CONSTANTS
  logic [DEPTH_SQ_W-1:0] depth_square;  // 1024 R0^2
  logic [RES_W-1:0] depth_step;  // 1024 (2 R0 + 1)

  assign depth_square = DEPTH_SQ_W'(depth_i) * DEPTH_SQ_W'(depth_i) << 10;
  assign depth_step   = (RES_W'(depth_i) << 11) + RES_W'(1024);

  // ELEMENT AND BEAM SELECT
  logic [$clog2(NUM_CHANNELS)-1:0] channel;
  lbf_point_t element;

  assign channel = count_q[PATH_W-1:1];

  assign element = bank_i == BANK_SELFTEST ? selftest_element(SELFTEST_GROUP_W'(channel)) : elem_i[bank_i[0]][channel];

  // STAGE 1: OPERANDS
  logic s1_valid_q;
  logic [PATH_W-1:0] s1_index_q;
  lbf_point_t s1_element_q;
  lbf_beam_geom_t [1:0] s1_beam_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= running_q;
  end

  // The stage data below and in the roots is read only under its valid bit, so it is not
  // reset, which keeps some 2,000 wide pipeline flops off the reset tree.
  always_ff @(posedge clk_i) begin
    s1_index_q   <= count_q;
    s1_element_q <= element;
    s1_beam_q[0] <= beam_i[{count_q[0], 1'b0}];
    s1_beam_q[1] <= beam_i[{count_q[0], 1'b1}];
  end

  // STAGE 2: DIFFERENCES
  logic s2_valid_q;
  logic [PATH_W-1:0] s2_index_q;
  logic signed [DIFF_W-1:0] s2_dx_q[2];
  logic signed [DIFF_W-1:0] s2_dz_q[2];
  logic signed [DIR_W-1:0] s2_sin_q[2];
  logic signed [DIR_W-1:0] s2_cos_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s2_valid_q <= 1'b0;
    else s2_valid_q <= s1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    s2_index_q <= s1_index_q;
    for (int b = 0; b < 2; b++) begin
      s2_dx_q[b]  <= DIFF_W'(s1_beam_q[b].origin.x) - DIFF_W'(s1_element_q.x);
      s2_dz_q[b]  <= DIFF_W'(s1_beam_q[b].origin.z) - DIFF_W'(s1_element_q.z);
      s2_sin_q[b] <= s1_beam_q[b].sin_theta;
      s2_cos_q[b] <= s1_beam_q[b].cos_theta;
    end
  end

  // STAGE 3: PRODUCTS
  logic s3_valid_q;
  logic [PATH_W-1:0] s3_index_q;
  logic signed [SQUARE_W-1:0] s3_dxx_q[2];
  logic signed [SQUARE_W-1:0] s3_dzz_q[2];
  logic signed [PRODUCT_W-1:0] s3_wx_q[2];
  logic signed [PRODUCT_W-1:0] s3_wz_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s3_valid_q <= 1'b0;
    else s3_valid_q <= s2_valid_q;
  end

  always_ff @(posedge clk_i) begin
    s3_index_q <= s2_index_q;
    for (int b = 0; b < 2; b++) begin
      s3_dxx_q[b] <= s2_dx_q[b] * s2_dx_q[b];
      s3_dzz_q[b] <= s2_dz_q[b] * s2_dz_q[b];
      s3_wx_q[b]  <= s2_sin_q[b] * s2_dx_q[b];
      s3_wz_q[b]  <= s2_cos_q[b] * s2_dz_q[b];
    end
  end

  // STAGE 4: DISTANCE AND ROUNDED PROJECTION
  logic s4_valid_q;
  logic [PATH_W-1:0] s4_index_q;
  logic [SQUARE_W:0] s4_dsq_q[2];
  logic signed [RES_W-1:0] s4_projection_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s4_valid_q <= 1'b0;
    else s4_valid_q <= s3_valid_q;
  end

  logic [SQUARE_W:0] dsq[2];
  logic signed [PRODUCT_W:0] projection[2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      dsq[b] = (SQUARE_W + 1)'(unsigned'(s3_dxx_q[b])) + (SQUARE_W + 1)'(unsigned'(s3_dzz_q[b]));
      projection[b] = (PRODUCT_W + 1)'(s3_wx_q[b]) + (PRODUCT_W + 1)'(s3_wz_q[b]) +
          (PRODUCT_W + 1)'(2 ** (PROJECTION_SHIFT - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    s4_index_q <= s3_index_q;
    for (int b = 0; b < 2; b++) begin
      s4_dsq_q[b] <= dsq[b];
      s4_projection_q[b] <= RES_W'(projection[b] >>> PROJECTION_SHIFT);
    end
  end

  // STAGE 5: TERMS OF Z(0)
  logic s5_valid_q;
  logic [PATH_W-1:0] s5_index_q;
  logic signed [WIDE_W-1:0] s5_square_q[2];
  logic signed [WIDE_W-1:0] s5_linear_q[2];
  logic signed [RES_W-1:0] s5_projection_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s5_valid_q <= 1'b0;
    else s5_valid_q <= s4_valid_q;
  end

  always_ff @(posedge clk_i) begin
    s5_index_q <= s4_index_q;
    for (int b = 0; b < 2; b++) begin
      s5_square_q[b] <= (WIDE_W'(s4_dsq_q[b]) << 4) + WIDE_W'(depth_square);
      s5_linear_q[b] <= s4_projection_q[b] * signed'({1'b0, depth_i});
      s5_projection_q[b] <= s4_projection_q[b];
    end
  end

  // STAGE 6: Z(0) AND Z(1)
  logic s6_valid_q;
  logic [PATH_W-1:0] s6_index_q;
  logic [RADICAND_W-1:0] s6_z0_q[2];
  logic [RADICAND_W-1:0] s6_z1_q[2];
  logic [RES_W-1:0] s6_projection_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s6_valid_q <= 1'b0;
    else s6_valid_q <= s5_valid_q;
  end

  logic signed [WIDE_W-1:0] z0[2];

  always_comb begin
    for (int b = 0; b < 2; b++) z0[b] = s5_square_q[b] + s5_linear_q[b];
  end

  always_ff @(posedge clk_i) begin
    s6_index_q <= s5_index_q;
    for (int b = 0; b < 2; b++) begin
      s6_z0_q[b] <= RADICAND_W'(z0[b]);
      s6_z1_q[b] <= RADICAND_W'(z0[b] + WIDE_W'(s5_projection_q[b]) + WIDE_W'(depth_step));
      s6_projection_q[b] <= s5_projection_q[b];
    end
  end

  // SQUARE ROOTS
  logic [SQRT_W-1:0] root0[2];
  logic [SQRT_W+1:0] remainder0[2];
  logic [SQRT_W-1:0] root1[2];

  for (genvar b = 0; b < 2; b++) begin : gen_root
    logic [SQRT_W+1:0] unused_remainder;

    lbf_dg_isqrt #(
        .IN_W(RADICAND_W)
    ) u_root0 (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (s6_valid_q),
        .radicand_i (s6_z0_q[b]),
        .root_o     (root0[b]),
        .remainder_o(remainder0[b])
    );

    lbf_dg_isqrt #(
        .IN_W(RADICAND_W)
    ) u_root1 (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (s6_valid_q),
        .radicand_i (s6_z1_q[b]),
        .root_o     (root1[b]),
        .remainder_o(unused_remainder)
    );
  end

  // SIDE BAND ALONG THE ROOTS
  logic [ROOT_STAGES-1:0] root_valid_q;
  logic [PATH_W-1:0] root_index_q[ROOT_STAGES];
  logic [RES_W-1:0] root_projection_q[ROOT_STAGES][2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) root_valid_q <= '0;
    else root_valid_q <= {root_valid_q[ROOT_STAGES-2:0], s6_valid_q};
  end

  always_ff @(posedge clk_i) begin
    root_index_q[0] <= s6_index_q;
    root_projection_q[0] <= s6_projection_q;
    for (int s = 1; s < ROOT_STAGES; s++) begin
      root_index_q[s] <= root_index_q[s-1];
      root_projection_q[s] <= root_projection_q[s-1];
    end
  end

  // DIRECTION CHECK
  // One squarer takes the eight codes of the line in turn, sin and cos of beams 0 to 3, and
  // marks every beam with s^2 + k^2 within 2^33 of 2^60. It starts with the initializer
  // and finishes three cycles before the first start state is formed.
  localparam int unsigned NUM_CODES = 2 * NUM_BEAMS;
  localparam int unsigned CODE_W = $clog2(NUM_CODES);
  localparam int unsigned HALF_W = DIR_W / 2;
  localparam int unsigned NORM_W = 2 * DIR_W;  // s^2 + k^2, unsigned
  localparam logic [NORM_W-1:0] NORM_UNIT = NORM_W'(1) << (2 * DIR_FRAC);
  localparam logic [NORM_W-1:0] NORM_LOW = NORM_UNIT - (NORM_W'(1) << 33);
  localparam logic [NORM_W-1:0] NORM_HIGH = NORM_UNIT + (NORM_W'(1) << 33);

  // The codes are taken in the first cycles of the channel sequence, which is longer.
  logic check_running;
  logic [CODE_W-1:0] code_index;
  logic signed [DIR_W-1:0] code;

  if (COUNT < NUM_CODES) begin : gen_count_error
    $error("lbf_dg_init: the channel sequence is shorter than the direction check");
  end

  assign check_running = running_q && count_q < PATH_W'(NUM_CODES);
  assign code_index = count_q[CODE_W-1:0];

  assign code = code_index[0] ? beam_i[code_index[CODE_W-1:1]].cos_theta :
      beam_i[code_index[CODE_W-1:1]].sin_theta;

  // Operand, split as s = 2^16 h + l with h signed and l unsigned
  localparam int unsigned CHECK_STAGES = 5;

  logic [CHECK_STAGES-1:0] check_valid_q;
  logic [CODE_W-1:0] check_index_q[CHECK_STAGES];
  logic signed [DIR_W-1:0] operand_q;
  logic signed [DIR_W-1:0] high_square_q;  // h^2
  logic signed [DIR_W:0] cross_q;  // h l
  logic [DIR_W-1:0] low_square_q;  // l^2
  logic [NORM_W-1:0] square_q;
  logic [DIR_W-1:0] partial_q;  // low half of s^2 + k^2
  logic carry_q;
  logic [DIR_W-1:0] square_high_q;
  logic [NORM_W-1:0] norm_q;  // s^2 + k^2
  logic signed [HALF_W-1:0] operand_high;
  logic [HALF_W-1:0] operand_low;
  logic first_low;
  logic first_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_valid_q <= '0;
    else check_valid_q <= {check_valid_q[CHECK_STAGES-2:0], check_running};
  end

  assign operand_high = operand_q[DIR_W-1:HALF_W];
  assign operand_low = operand_q[HALF_W-1:0];
  assign first_low = !check_index_q[2][0];
  assign first_high = !check_index_q[3][0];

  // The sum of a beam's two squares is split at bit 32, low half first, so that no carry
  // runs through all 64 bits in one cycle.
  always_ff @(posedge clk_i) begin
    check_index_q[0] <= code_index;
    for (int k = 1; k < CHECK_STAGES; k++) check_index_q[k] <= check_index_q[k-1];
    operand_q <= code;
    high_square_q <= operand_high * operand_high;
    cross_q <= operand_high * signed'({1'b0, operand_low});
    low_square_q <= operand_low * operand_low;
    square_q <= {high_square_q, low_square_q} + (NORM_W'(cross_q) << (HALF_W + 1));
    {carry_q, partial_q} <= (DIR_W + 1)'(first_low ? '0 : partial_q) +
        (DIR_W + 1)'(square_q[DIR_W-1:0]);
    square_high_q <= square_q[NORM_W-1:DIR_W];
    norm_q[NORM_W-1:DIR_W] <= (first_high ? '0 : norm_q[NORM_W-1:DIR_W]) + square_high_q +
        DIR_W'(carry_q);
    norm_q[DIR_W-1:0] <= partial_q;
  end

  // Verdict of a beam once both of its squares are in
  logic [NUM_BEAMS-1:0] unit_q;  // beam is a unit direction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q <= '0;
    end else if (check_valid_q[CHECK_STAGES-1] && check_index_q[CHECK_STAGES-1][0]) begin
      unit_q[check_index_q[CHECK_STAGES-1][CODE_W-1:1]] <= norm_q >= NORM_LOW &&
          norm_q <= NORM_HIGH;
    end
  end

  logic check_busy;

  assign check_busy = check_running || (|check_valid_q);

  // START STATE
  logic write_valid_q;
  logic [PATH_W-1:0] write_index_q;
  lbf_dg_state_t write_state_q[2];
  lbf_dg_state_t write_state_d[2];
  logic [SQRT_W:0] rounded0[2];
  logic [SQRT_W:0] rounded1[2];
  logic signed [RES_W-1:0] correction[2];
  logic signed [RES_W-1:0] residual[2];
  logic signed [ROOT_W:0] step[2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      rounded0[b] = (SQRT_W + 1)'(root0[b]) + (SQRT_W + 1)'(2);
      rounded1[b] = (SQRT_W + 1)'(root1[b]) + (SQRT_W + 1)'(2);

      // 4 Q(0) = y - correction, so 16 Q(0)^2 follows from y^2 without a multiplier
      correction[b] = RES_W'(rounded0[b][1:0]) - RES_W'(2);
      residual[b] = RES_W'(remainder0[b]) + ((correction[b] * RES_W'(root0[b])) <<< 1) -
          correction[b] * correction[b];
      step[b] = signed'((ROOT_W + 1)'(rounded1[b] >> 2)) - signed'((ROOT_W + 1)'(rounded0[b] >> 2));

      write_state_d[b].delay = delay_term_i + signed'(DELAY_W'(rounded0[b] >> 2));
      write_state_d[b].residual = residual[b];
      write_state_d[b].projection = root_projection_q[ROOT_STAGES-1][b];
      if (step[b] > (ROOT_W + 1)'(STEP_MAX)) begin
        write_state_d[b].step  = STEP_W'(STEP_MAX);
        write_state_d[b].fault = 1'b1;
      end else if (step[b] < -(ROOT_W + 1)'(STEP_MAX)) begin
        write_state_d[b].step  = STEP_W'(-STEP_MAX);
        write_state_d[b].fault = 1'b1;
      end else begin
        write_state_d[b].step  = STEP_W'(step[b]);
        write_state_d[b].fault = 1'b0;
      end

      // A start root above ROOT_MAX lies beyond the legal path and faults from sample 0
      if (rounded0[b] >> 2 > (SQRT_W + 1)'(ROOT_MAX)) write_state_d[b].fault = 1'b1;

      // Every channel-beam of a beam off the unit circle starts faulted at Q(0) = 0
      if (!unit_q[{root_index_q[ROOT_STAGES-1][0], 1'(b)}]) begin
        write_state_d[b] = '{
            fault: 1'b1,
            step: '0,
            delay: delay_term_i,
            residual: '0,
            projection: '0
        };
      end
    end
  end

  // The delay generator keeps copies of these registers for its groups of trackers, which
  // load the same next values, so these drive only the fault flag and the copy checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_index_q <= '0;
      write_state_q <= '{default: '0};
    end else begin
      write_valid_q <= root_valid_q[ROOT_STAGES-1];
      write_index_q <= root_index_q[ROOT_STAGES-1];
      write_state_q <= write_state_d;
    end
  end

  assign write_valid_o = write_valid_q;
  assign write_index_o = write_index_q;
  assign write_state_o = write_state_q;
  assign write_fault_o = write_valid_q && (write_state_q[0].fault || write_state_q[1].fault);
  assign write_valid_next_o = root_valid_q[ROOT_STAGES-1];
  assign write_index_next_o = root_index_q[ROOT_STAGES-1];
  assign write_state_next_o = write_state_d;

  assign busy_o = running_q || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q ||
      s5_valid_q || s6_valid_q || (|root_valid_q) || write_valid_q || check_busy;

  // ASSERTIONS
  `LBF_ASSERT(a_start_idle, start_i |-> !busy_o)
  `LBF_ASSERT(a_check_before_write, root_valid_q[ROOT_STAGES-1] |-> !check_busy)
  `LBF_ASSERT_KNOWN(a_write_known, write_valid_o)

endmodule
