// Tracker datapath: exact rounded-root recursion for two channel-beams.
module lbf_dg_tracker
  import lbf_pkg::*;
  import lbf_delaygen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic tick_i,  // own copy of the tick
    input logic step_i,
    input logic [RES_W-1:0] depth_term_i,
    input logic signed [DELAY_W-1:0] delay_term_i,  // T + 8 R of the sample stepped from
    input logic signed [DELAY_W-1:0] next_delay_term_i,  // T + 8 R of the sample stepped to
    input logic write_i,
    input lbf_dg_state_t write_state_i[2],
    output logic signed [DELAY_W-1:0] delay_o[2],
    output logic [1:0] fault_o,
    output logic new_fault_o
);

  `include "lbf_assert.svh"

  localparam int unsigned PRED_W = ROOT_W + 1;
  localparam int unsigned SPAN_W = ROOT_W + 2;
  localparam int unsigned CMP_W = RES_W + 1;

  lbf_dg_state_t state_q[2];

  // The tick also names the beam in stage 2, which is the first beam in the second cycle.
  logic tick;

  assign tick = tick_i;

  // STAGE 1: PREDICTION AND DISTANCE TO IT
  lbf_dg_state_t current;
  logic signed [PRED_W-1:0] root;  // Q
  logic signed [PRED_W-1:0] predicted;
  logic signed [SPAN_W-1:0] span;  // 2 Q + v
  logic signed [2:0] digit_high;
  logic signed [2:0] digit_low;
  logic signed [RES_W-1:0] part_high;
  logic signed [RES_W-1:0] part_low;
  logic [RES_W-1:0] distance;

  assign current = state_q[!tick];

  logic unused_fault;
  assign unused_fault = current.fault;

  // The step v is split as 4 a + b with a in -2..2 and b in -2..1, so 16 v (2 Q + v) is
  // two selected multiples of the span and the whole distance is one multi-operand sum.
  always_comb begin
    root = PRED_W'(current.delay - delay_term_i);
    predicted = root + PRED_W'(current.step);
    span = (SPAN_W'(root) <<< 1) + SPAN_W'(current.step);
    digit_high = 3'((current.step + STEP_W'(2)) >>> 2);
    digit_low = 3'(current.step - (STEP_W'(digit_high) <<< 2));

    case (digit_high)
      -3'sd2:  part_high = -(RES_W'(span) <<< 1);
      -3'sd1:  part_high = -RES_W'(span);
      3'sd1:   part_high = RES_W'(span);
      3'sd2:   part_high = RES_W'(span) <<< 1;
      default: part_high = '0;
    endcase

    case (digit_low)
      -3'sd2:  part_low = -(RES_W'(span) <<< 1);
      -3'sd1:  part_low = -RES_W'(span);
      3'sd1:   part_low = RES_W'(span);
      default: part_low = '0;
    endcase

    distance = current.residual + current.projection + depth_term_i - (part_high <<< 6) -
        (part_low <<< 4);
  end

  logic s1_valid_q;
  logic signed [RES_W-1:0] s1_distance_q;
  logic signed [PRED_W-1:0] s1_predicted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= step_i;
  end

  // Loaded in every cycle and read only under s1_valid_q, so left off the reset tree
  always_ff @(posedge clk_i) begin
    s1_distance_q  <= distance;
    s1_predicted_q <= predicted;
  end

  // STAGE 2: CANDIDATE SELECT
  // The beam of stage 2 is written only at the end of this stage, so its step, fault and
  // projection are read from its state rather than staged.
  logic signed [STEP_W-1:0] held_step;
  logic held_fault;
  logic [RES_W-1:0] held_projection;

  assign held_step = state_q[tick].step;
  assign held_fault = state_q[tick].fault;
  assign held_projection = state_q[tick].projection;

  logic signed [CMP_W-1:0] wide;
  logic signed [CMP_W-1:0] times16;
  logic signed [CMP_W-1:0] times32;
  logic signed [CMP_W-1:0] times64;
  logic signed [CMP_W-1:0] margin[6];  // d - T_j, j = -2 to 3
  logic signed [RES_W-1:0] residual[5];  // e(n + 1) for j = -2 to 2
  logic [5:0] above;
  logic signed [3:0] low;
  logic signed [3:0] high;
  logic signed [3:0] pick;
  logic signed [3:0] choice;
  logic miss;
  logic [2:0] limit;
  logic over;
  lbf_dg_state_t next;

  // Each compare is the sign of one sum, one bit wider than d so that it never wraps.
  always_comb begin
    wide = CMP_W'(s1_distance_q);
    times16 = CMP_W'(s1_predicted_q) <<< 4;
    times32 = CMP_W'(s1_predicted_q) <<< 5;
    times64 = CMP_W'(s1_predicted_q) <<< 6;

    margin[0] = wide + times64 + times16 - CMP_W'(100);
    margin[1] = wide + times32 + times16 - CMP_W'(36);
    margin[2] = wide + times16 - CMP_W'(4);
    margin[3] = wide - times16 - CMP_W'(4);
    margin[4] = wide - times32 - times16 - CMP_W'(36);
    margin[5] = wide - times64 - times16 - CMP_W'(100);
    for (int t = 0; t < 6; t++) above[t] = !margin[t][CMP_W-1];

    residual[0] = s1_distance_q + RES_W'(times64) - RES_W'(64);
    residual[1] = s1_distance_q + RES_W'(times32) - RES_W'(16);
    residual[2] = s1_distance_q;
    residual[3] = s1_distance_q - RES_W'(times32) - RES_W'(16);
    residual[4] = s1_distance_q - RES_W'(times64) - RES_W'(64);

    low = (held_step < -6) ? 4'(-STEP_MAX - held_step) : -4'sd2;
    high = (held_step > 6) ? 4'(STEP_MAX - held_step) : 4'sd2;
    pick = 4'(above[1]) + 4'(above[2]) + 4'(above[3]) + 4'(above[4]) - 4'sd2;
    miss = !above[low+2] || above[high+3];
    if (pick < low) choice = low;
    else if (pick > high) choice = high;
    else choice = pick;

    // Qp + j passes ROOT_MAX exactly when d reaches T_j for j = ROOT_MAX + 1 - Qp, so the
    // limit takes one of the compares above instead of an adder after the select.
    limit = 3'(PRED_W'(ROOT_MAX + 3) - s1_predicted_q);
    if (s1_predicted_q > signed'(PRED_W'(ROOT_MAX + 2))) over = 1'b1;
    else if (s1_predicted_q < signed'(PRED_W'(ROOT_MAX - 1))) over = 1'b0;
    else over = above[limit];

    next.delay = next_delay_term_i + DELAY_W'(s1_predicted_q) + DELAY_W'(choice);
    next.step = held_step + STEP_W'(choice);
    next.residual = residual[choice+2];
    next.projection = held_projection;
    next.fault = 1'b0;
  end

  // STATE
  // A faulted channel-beam holds its last good state, so the step that finds the fault
  // sets only the fault bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: '0};
    end else if (write_i) begin
      state_q <= write_state_i;
    end else if (s1_valid_q && !held_fault) begin
      if (miss || over) state_q[tick].fault <= 1'b1;
      else state_q[tick] <= next;
    end
  end

  assign delay_o[0] = state_q[0].delay;
  assign delay_o[1] = state_q[1].delay;
  assign fault_o = {state_q[1].fault, state_q[0].fault};
  assign new_fault_o = s1_valid_q && (miss || over) && !held_fault;

  // ASSERTIONS
  `LBF_ASSERT(a_write_idle, write_i |-> !step_i && !s1_valid_q)
  `LBF_ASSERT(a_step_whole_period, step_i && tick |=> step_i)
  `LBF_ASSERT(a_root_range, step_i && !current.fault |-> root <= signed'(PRED_W'(ROOT_MAX)))
  `LBF_ASSERT(a_step_range,
              s1_valid_q |-> next.step >= -STEP_W'(STEP_MAX) && next.step <= STEP_W'(STEP_MAX))

`ifndef SYNTHESIS
  // From the step that finds a fault to the next start state, only the fault bit changes.
  lbf_dg_state_t last_state_q[2];
  logic [1:0] hold_q;

  always_ff @(posedge clk_i) begin
    last_state_q <= state_q;
    for (int b = 0; b < 2; b++) begin
      hold_q[b] <= !write_i && (state_q[b].fault || (s1_valid_q && tick == 1'(b) && (miss || over)));
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_hold
    lbf_dg_state_t held;

    always_comb begin
      held = last_state_q[b];
      held.fault = 1'b1;
    end

    `LBF_ASSERT(a_fault_hold, hold_q[b] |-> state_q[b] == held)
  end
`endif

endmodule
