// One FFT stage: butterfly, rotation and the shuffle into the next stage.
module lbf_fft_stage
  import lbf_fft_twiddle_pkg::*;
#(
    parameter int unsigned STAGE = 1,  // 1 to 8
    parameter int unsigned IN_W = 25,
    parameter bit INVERSE = 1'b0,
    parameter logic [1:0] KEEP_LANES = 2'b11,  // last stage only, lane l built when bit l is set
    localparam int unsigned OUT_W = INVERSE ? IN_W + 1 : IN_W
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,      // first cycle of a block at the input
    input  logic signed [ IN_W-1:0] in_re_i [2],
    input  logic signed [ IN_W-1:0] in_im_i [2],
    output logic                    start_o,
    output logic signed [OUT_W-1:0] out_re_o[2],
    output logic signed [OUT_W-1:0] out_im_o[2]
);

  `include "lbf_assert.svh"

  localparam int unsigned COUNT_W = 7;
  localparam int unsigned BIT = 8 - STAGE;  // index bit of the butterfly
  localparam bit TRIVIAL = (STAGE % 2 == 1) && (STAGE < 8);
  localparam bit GENERAL = (STAGE % 2 == 0) && (STAGE < 8);
  localparam int unsigned SHUFFLE_DEPTH = (STAGE < 8) ? (1 << (7 - STAGE)) : 1;
  localparam int unsigned ROTATE_LAT = GENERAL ? 2 : 0;
  localparam int unsigned SUM_W = IN_W + 2;

  logic [COUNT_W-1:0] count, count_q;
  logic signed [OUT_W-1:0] bf_re_q[2], bf_im_q[2];
  logic bf_start_q;
  logic signed [OUT_W-1:0] rot_re[2], rot_im[2];
  logic [COUNT_W-1:0] rot_count;
  logic rot_start;

  // CYCLE COUNT
  // The registered count belongs to the word in the butterfly register.
  assign count = start_i ? '0 : count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      bf_start_q <= 1'b0;
    end else begin
      count_q <= count;
      bf_start_q <= start_i;
    end
  end

  // BUTTERFLY
  // Lane 0 takes the sum and lane 1 the difference, each as {re, im} in parts 0 and 1. A lane
  // that is not kept is tied to zero.
  for (genvar lane = 0; lane < 2; lane++) begin : gen_butterfly
    if (KEEP_LANES[lane]) begin : gen_kept
      logic signed [SUM_W-1:0] result[2];

      if (lane == 0) begin : gen_sum
        assign result[0] = SUM_W'(in_re_i[0]) + SUM_W'(in_re_i[1]);
        assign result[1] = SUM_W'(in_im_i[0]) + SUM_W'(in_im_i[1]);
      end else begin : gen_difference
        assign result[0] = SUM_W'(in_re_i[0]) - SUM_W'(in_re_i[1]);
        assign result[1] = SUM_W'(in_im_i[0]) - SUM_W'(in_im_i[1]);
      end

      // The forward transform halves every butterfly with round half up.
      if (INVERSE) begin : gen_unscaled
        always_ff @(posedge clk_i) begin
          bf_re_q[lane] <= result[0][OUT_W-1:0];
          bf_im_q[lane] <= result[1][OUT_W-1:0];
        end
      end else begin : gen_scaled
        logic signed [SUM_W-1:0] rounded[2];

        for (genvar part = 0; part < 2; part++) begin : gen_round
          assign rounded[part] = result[part] + SUM_W'(1);
        end

        always_ff @(posedge clk_i) begin
          bf_re_q[lane] <= rounded[0][OUT_W:1];
          bf_im_q[lane] <= rounded[1][OUT_W:1];
        end
      end
    end else begin : gen_dropped
      assign bf_re_q[lane] = '0;
      assign bf_im_q[lane] = '0;
    end
  end

  // ROTATION
  if (TRIVIAL) begin : gen_trivial
    logic negate;

    assign negate = count_q[BIT-1];
    assign rot_re[0] = bf_re_q[0];
    assign rot_im[0] = bf_im_q[0];
    if (INVERSE) begin : gen_plus_j
      assign rot_re[1] = negate ? -bf_im_q[1] : bf_re_q[1];
      assign rot_im[1] = negate ? bf_re_q[1] : bf_im_q[1];
    end else begin : gen_minus_j
      assign rot_re[1] = negate ? bf_im_q[1] : bf_re_q[1];
      assign rot_im[1] = negate ? -bf_re_q[1] : bf_im_q[1];
    end
    assign rot_count = count_q;
    assign rot_start = bf_start_q;
  end else if (GENERAL) begin : gen_general
    logic signed [TWIDDLE_W-1:0] cos_q[2], sin_q[2];
    logic [COUNT_W-1:0] count_pipe_q[ROTATE_LAT];
    logic start_pipe_q[ROTATE_LAT];

    // Twiddle index (count mod 2^BIT) (count[BIT] + 2 lane) 2^(STAGE-2), looked up a
    // cycle early so that the table is off the multiplier path.
    for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
      logic [7:0] factor;
      logic [7:0] index;

      assign factor = 8'(count[BIT]) + 8'(2 * lane);
      assign index  = (8'(count[BIT-1:0]) * factor) << (STAGE - 2);

      always_ff @(posedge clk_i) begin
        cos_q[lane] <= TWIDDLE_COS[index];
        sin_q[lane] <= TWIDDLE_SIN[index];
      end

      lbf_fft_rotator #(
          .WIDTH  (OUT_W),
          .INVERSE(INVERSE)
      ) u_rotator (
          .clk_i(clk_i),
          .re_i (bf_re_q[lane]),
          .im_i (bf_im_q[lane]),
          .cos_i(cos_q[lane]),
          .sin_i(sin_q[lane]),
          .re_o (rot_re[lane]),
          .im_o (rot_im[lane])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_pipe_q <= '{default: '0};
        start_pipe_q <= '{default: 1'b0};
      end else begin
        count_pipe_q[0] <= count_q;
        start_pipe_q[0] <= bf_start_q;
        for (int i = 1; i < ROTATE_LAT; i++) begin
          count_pipe_q[i] <= count_pipe_q[i-1];
          start_pipe_q[i] <= start_pipe_q[i-1];
        end
      end
    end

    assign rot_count = count_pipe_q[ROTATE_LAT-1];
    assign rot_start = start_pipe_q[ROTATE_LAT-1];
  end else begin : gen_none
    assign rot_re = bf_re_q;
    assign rot_im = bf_im_q;
    assign rot_count = count_q;
    assign rot_start = bf_start_q;
  end

  // SHUFFLE
  if (STAGE < 8) begin : gen_shuffle
    logic [2*OUT_W-1:0] word_in[2], word_out[2];

    for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
      assign word_in[lane]  = {rot_im[lane], rot_re[lane]};
      assign out_re_o[lane] = word_out[lane][OUT_W-1:0];
      assign out_im_o[lane] = word_out[lane][2*OUT_W-1:OUT_W];
    end

    lbf_fft_shuffle #(
        .DEPTH(SHUFFLE_DEPTH),
        .WIDTH(2 * OUT_W)
    ) u_shuffle (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .swap_i(rot_count[BIT-1]),
        .in_i  (word_in),
        .out_o (word_out)
    );

    // START DELAY
    // Block starts are at least a block apart, longer than the shuffle, so one countdown
    // carries the start through it. The count is the number of edges until start_o, 0 when
    // idle.
    localparam int unsigned WAIT_W = $clog2(SHUFFLE_DEPTH + 1);

    logic [WAIT_W-1:0] start_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_wait_q <= '0;
      end else if (rot_start) begin
        start_wait_q <= WAIT_W'(SHUFFLE_DEPTH);
      end else if (start_wait_q != '0) begin
        start_wait_q <= start_wait_q - 1'b1;
      end
    end

    assign start_o = (start_wait_q == WAIT_W'(1));

    `LBF_ASSERT(a_start_wait_idle, rot_start |-> start_wait_q == '0 || start_o)

    // DELAY-LINE DATA CHECK
    // The line is written in every cycle from datapath registers that are not reset, so its
    // words are checked here, where the blocks are known. Each stored word is the lane 1
    // input word, or the lane 0 input word of the same cycle, or a lane 1 word of the same
    // block read back from the line, so both input words are checked in the 128 cycles of
    // every block. The block flag exists for this check only.
`ifdef LBF_CHECK_LOGIC
    logic block_q;  // shuffle input inside a block, after its first word
    logic in_block;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        block_q <= 1'b0;
      end else if (rot_start) begin
        block_q <= 1'b1;
      end else if (rot_count == '1) begin
        block_q <= 1'b0;
      end
    end

    assign in_block = rot_start || block_q;
`endif

    `LBF_ASSERT_KNOWN_IF(a_shuffle_in_known, in_block, {word_in[1], word_in[0]})
  end else begin : gen_last
    logic unused_count;

    assign unused_count = ^rot_count;
    assign out_re_o = rot_re;
    assign out_im_o = rot_im;
    assign start_o = rot_start;
  end

  // ASSERTIONS
  // Only the last stage may drop a lane, because every earlier lane feeds both lanes after it.
  if (STAGE < 8 && KEEP_LANES != 2'b11) begin : gen_lane_error
    $error("lbf_fft_stage: KEEP_LANES must be 2'b11 before the last stage");
  end
  if (KEEP_LANES == 2'b00) begin : gen_empty_error
    $error("lbf_fft_stage: KEEP_LANES keeps no lane");
  end

  // The shuffles rely on block starts at least one block apart.
  `LBF_ASSERT(a_start_spacing, start_i |=> !start_i [* 127])
  `LBF_ASSERT_KNOWN(a_start_known, start_i)

endmodule
