// Window base and tap selection of one channel.
module lbf_dg_base
  import lbf_pkg::*;
  import lbf_delaygen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic seed_i,  // take m(0) from the start states
    input logic load_i,  // load base and taps
    input logic advance_i,  // load of a sample n >= 1
    input logic [BASE_W-1:0] base_term_i,  // F - 3
    input logic signed [DELAY_W-1:0] delay_i[NUM_BEAMS],
    input logic [NUM_BEAMS-1:0] fault_i,
    output logic [BASE_W-1:0] base_o,
    output lbf_tap_sel_t tap_o[NUM_BEAMS],
    output logic signed [TAP_POS_W-1:0] position_o[NUM_BEAMS]
);

  `include "lbf_assert.svh"

  localparam int unsigned SPREAD_W = TAP_POS_W + 2;

  logic signed [TAP_POS_W-1:0] position[NUM_BEAMS];

  // TAP POSITIONS
  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) position[b] = delay_i[b][DELAY_W-1:PHASE_W];
  end

  assign position_o = position;

  // SPREAD OF THE LIVE BEAMS
  // A faulted beam drops out of the spread. With every beam faulted, all four count.
  logic all_faulted;
  logic [NUM_BEAMS-1:0] live;
  logic [1:0] pair_live;
  logic signed [TAP_POS_W-1:0] first_pair[2];
  logic signed [TAP_POS_W-1:0] last_pair[2];
  logic signed [TAP_POS_W-1:0] first;
  logic signed [TAP_POS_W-1:0] last;
  logic signed [SPREAD_W-1:0] spread_sum;  // i_min + i_max
  logic signed [TAP_POS_W-1:0] middle;  // m*

  assign all_faulted = &fault_i;
  assign live = all_faulted ? '1 : ~fault_i;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      pair_live[h] = live[2*h] || live[2*h+1];
      if (!live[2*h]) begin
        first_pair[h] = position[2*h+1];
        last_pair[h]  = position[2*h+1];
      end else if (!live[2*h+1]) begin
        first_pair[h] = position[2*h];
        last_pair[h]  = position[2*h];
      end else begin
        first_pair[h] = (position[2*h+1] < position[2*h]) ? position[2*h+1] : position[2*h];
        last_pair[h]  = (position[2*h+1] > position[2*h]) ? position[2*h+1] : position[2*h];
      end
    end

    if (!pair_live[0]) begin
      first = first_pair[1];
      last  = last_pair[1];
    end else if (!pair_live[1]) begin
      first = first_pair[0];
      last  = last_pair[0];
    end else begin
      first = (first_pair[1] < first_pair[0]) ? first_pair[1] : first_pair[0];
      last  = (last_pair[1] > last_pair[0]) ? last_pair[1] : last_pair[0];
    end

    spread_sum = SPREAD_W'(first) + SPREAD_W'(last);
    middle = TAP_POS_W'(spread_sum >>> 1);
  end

  // BASE STEP
  // The base moves on by one when no beam is live or m* lies above it, which is
  // i_min + i_max >= 2 m + 2, and holds otherwise.
  logic signed [TAP_POS_W-1:0] middle_q;  // m
  logic signed [SPREAD_W-1:0] step_threshold;
  logic move;

  assign step_threshold = (SPREAD_W'(middle_q) <<< 1) + SPREAD_W'(2);
  assign move = advance_i && (all_faulted || spread_sum >= step_threshold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) middle_q <= '0;
    else if (seed_i) middle_q <= middle;
    else if (move) middle_q <= middle_q + 1'b1;
  end

  // OFFSETS AND MUTES
  // Both offsets, for a base that holds and for one that moves on, are formed from the
  // registered m so that the step decides only the final select.
  logic signed [SPREAD_W-1:0] relative[NUM_BEAMS];  // i - m
  lbf_tap_sel_t tap_hold[NUM_BEAMS];
  lbf_tap_sel_t tap_move[NUM_BEAMS];

  function automatic lbf_tap_sel_t tap_select(logic signed [SPREAD_W-1:0] offset, logic fault,
                                              logic [PHASE_W-1:0] phase);
    if (fault || offset < 0 || offset > 4) return '{mute: 1'b1, offset: '0, phase: '0};
    else return '{mute: 1'b0, offset: TAP_OFFSET_W'(offset), phase: phase};
  endfunction

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      relative[b] = SPREAD_W'(position[b]) - SPREAD_W'(middle_q);
      tap_hold[b] = tap_select(relative[b] + SPREAD_W'(2), fault_i[b], delay_i[b][PHASE_W-1:0]);
      tap_move[b] = tap_select(relative[b] + SPREAD_W'(1), fault_i[b], delay_i[b][PHASE_W-1:0]);
    end
  end

  // OUTPUTS
  // The base is F - 3 + m, formed from the line term once m(0) is known and counted on
  // from there.
  localparam lbf_tap_sel_t TAP_MUTED = '{mute: 1'b1, offset: '0, phase: '0};

  logic [BASE_W-1:0] base_q;
  lbf_tap_sel_t tap_q[NUM_BEAMS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      tap_q  <= '{NUM_BEAMS{TAP_MUTED}};
    end else if (load_i) begin
      if (!advance_i) base_q <= base_term_i + BASE_W'(middle_q);
      else if (move) base_q <= base_q + 1'b1;
      tap_q <= move ? tap_move : tap_hold;
    end
  end

  assign base_o = base_q;
  assign tap_o  = tap_q;

  // ASSERTIONS
  `LBF_ASSERT(a_advance_loads, advance_i |-> load_i && !seed_i)

`ifndef SYNTHESIS
  logic [BASE_W-1:0] last_base_q;
  logic advanced_q;

  always_ff @(posedge clk_i) begin
    last_base_q <= base_q;
    advanced_q  <= advance_i;
  end

  `LBF_ASSERT(a_base_advance, advanced_q |-> BASE_W'(base_q - last_base_q) <= BASE_W'(1))
`endif

endmodule
