// Delay generator: line initializer and per channel-beam delay tracking.
module lbf_delaygen
  import lbf_pkg::*;
  import lbf_delaygen_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic tick_next_i,
    input logic [NUM_SLOTS-1:0] slot_valid_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic admit_valid_i,
    input logic [SLOT_W-1:0] admit_slot_i,
    input lbf_point_t elem_i[NUM_BANKS][NUM_CHANNELS],
    input lbf_bank_regs_t bank_regs_i[NUM_BANKS],
    output logic dg_fill_o,
    output logic dg_valid_o,
    output lbf_tag_t dg_tag_o,
    output logic [BASE_W-1:0] dg_base_o[NUM_CHANNELS],
    output lbf_tap_sel_t dg_tap_o[NUM_CHANNELS][NUM_BEAMS],
    output logic dg_trk_fault_o
);

  `include "lbf_assert.svh"

  localparam int unsigned NUM_PATHS = 2 * NUM_CHANNELS;
  localparam int unsigned PATH_W = $clog2(NUM_PATHS);

  // LOCAL TICK
  // The control logic and every tracker take the tick from their own copies, so that no
  // flop drives them all. The trackers' copies come in groups of eight channels.
  localparam int unsigned GROUP_CHANNELS = 8;
  localparam int unsigned NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int unsigned GROUP_PATHS = NUM_PATHS / NUM_GROUPS;

  logic tick;
  logic tick_change;
  logic [NUM_PATHS-1:0] path_tick;

  assign tick_change = tick_next_i ^ tb_i.tick;

  lbf_tick_copy u_tick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .change_i(tick_change),
      .tick_o  (tick)
  );

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_tick_group
    lbf_tick_fanout #(
        .COPIES(GROUP_PATHS)
    ) u_tick_fanout (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .tick_i     (tb_i.tick),
        .tick_next_i(tick_next_i),
        .tick_o     (path_tick[g*GROUP_PATHS+:GROUP_PATHS])
    );
  end

  // WAITING LINE
  logic pending_q;
  logic [SLOT_W-1:0] pending_slot_q;
  lbf_bank_e pending_bank;
  logic [PERIOD_W-1:0] pending_fire;
  logic [LATENCY_W-1:0] pending_latency;
  logic signed [T0_W-1:0] pending_t0;
  logic [NSAMP_W-1:0] pending_samples;
  logic [PERIOD_W-1:0] start_period;
  logic [PERIOD_W-1:0] until_start;
  logic start;

  assign pending_bank = desc_i[pending_slot_q].bank;
  assign pending_fire = desc_i[pending_slot_q].fire_period;
  assign pending_latency = desc_i[pending_slot_q].entry.latency;
  assign pending_t0 = desc_i[pending_slot_q].entry.t0;
  assign pending_samples = desc_i[pending_slot_q].entry.num_samples;
  assign start_period = pending_fire + PERIOD_W'(pending_latency) - PERIOD_W'(FE_LEAD + INIT_LEAD);
  assign until_start = start_period - tb_i.period - PERIOD_W'(2);

  // Start in the second cycle of the period before, so the line counter holds -INIT_LEAD
  // for the whole start period.
  logic active_q;
  assign start = pending_q && !active_q && !tick && until_start[PERIOD_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_slot_q <= '0;
    end else if (admit_valid_i) begin
      pending_q <= 1'b1;
      pending_slot_q <= admit_slot_i;
    end else if (start) begin
      pending_q <= 1'b0;
    end
  end

  // ACTIVE LINE
  logic [SLOT_W-1:0] slot_q;
  logic [BASE_W-1:0] base_term_d;  // F - 3
  logic [BASE_W-1:0] base_term_q;
  logic [NSAMP_W-1:0] samples_q;
  logic [DEPTH_W-1:0] depth_q;
  logic signed [DELAY_W-1:0] offset0_q;  // T + 8 R0
  logic signed [REL_W-1:0] rel_q;  // period relative to sample 0
  lbf_bank_e line_bank;
  lbf_bank_e line_bank_q;  // registered, as it selects the whole element table
  lbf_beam_geom_t [NUM_BEAMS-1:0] line_beam;
  logic [DEPTH_W-1:0] start_depth;
  logic signed [REL_W-1:0] rel_next;
  logic fill_next;
  logic valid_next;
  logic [INDEX_W-1:0] index_next;
  logic step;
  logic init_start_q;
  logic step_q;
  logic active_next;
  logic signed [REL_W-1:0] rel_after;
  logic [NSAMP_W-1:0] samples_after;
  logic step_next;
  logic finish;

  assign line_bank = desc_i[slot_q].bank;
  assign line_beam = desc_i[slot_q].entry.beam;
  assign start_depth = (pending_bank == BANK_SELFTEST) ? SELFTEST_DEPTH :
      bank_regs_i[pending_bank[0]].start_depth;

  assign rel_next = rel_q + 1'b1;
  assign fill_next = active_q && rel_next >= -REL_W'(WINDOW_FILL) && rel_next < 0;
  assign valid_next = active_q && rel_next >= 0 && rel_next < signed'(REL_W'(samples_q));
  assign index_next = valid_next ? INDEX_W'(rel_next) : '0;
  assign finish = !tick && valid_next && rel_next == signed'(REL_W'(samples_q - 1'b1));
  assign step = active_q && rel_q >= -1 && rel_q <= signed'(REL_W'(samples_q)) - 3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      slot_q <= '0;
      rel_q <= '0;
      init_start_q <= 1'b0;
    end else begin
      init_start_q <= start;
      if (start) begin
        active_q <= 1'b1;
        slot_q <= pending_slot_q;
        rel_q <= -REL_W'(INIT_LEAD);
      end else if (finish) begin
        active_q <= 1'b0;
      end else if (active_q && !tick) begin
        rel_q <= rel_next;
      end
    end
  end

  // The step flag of the coming cycle is registered, because it reaches every tracker.
  always_comb begin
    active_next   = start || (active_q && !finish);
    samples_after = start ? pending_samples : samples_q;
    if (start) rel_after = -REL_W'(INIT_LEAD);
    else if (active_q && !tick && !finish) rel_after = rel_next;
    else rel_after = rel_q;
    step_next = active_next && rel_after >= -1 && rel_after <= signed'(REL_W'(samples_after)) - 3;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) step_q <= 1'b0;
    else step_q <= step_next;
  end

  // The base term is formed once here and loaded by this register and every group's copy
  always_comb begin
    base_term_d = base_term_q;
    if (start) begin
      base_term_d = BASE_W'(pending_fire - PERIOD_W'(3));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_term_q <= '0;
      samples_q <= '0;
      line_bank_q <= BANK_0;
      depth_q <= '0;
      offset0_q <= '0;
    end else begin
      base_term_q <= base_term_d;
      if (start) begin
        samples_q <= pending_samples;
        line_bank_q <= pending_bank;
        depth_q <= start_depth;
        offset0_q <= DELAY_W'(pending_t0) + signed'(DELAY_W'(start_depth) << 3);
      end
    end
  end

  // COMMON TERMS OF THE STEP
  // The step from sample n to n + 1 runs in period P0 + n - 1. Its first stage needs K(n)
  // and T + 8 R(n) in both cycles of that period, and its second stage needs
  // T + 8 R(n + 1) in the second cycle and in the tick cycle after, so that term moves on
  // at the end of tick cycles.

  // The next values are formed once here and loaded by these registers and by every
  // group's copy. These registers drive only the hold path and the copy checks.
  logic [RES_W-1:0] depth_term_d;
  logic signed [DELAY_W-1:0] delay_term_d;
  logic signed [DELAY_W-1:0] next_delay_term_d;
  logic signed [DELAY_W-1:0] line_delay_term;
  logic [RES_W-1:0] depth_term_q;
  logic signed [DELAY_W-1:0] delay_term_q;
  logic signed [DELAY_W-1:0] next_delay_term_q;

  assign line_delay_term = offset0_q + (DELAY_W'(rel_q + 2) <<< 3);

  always_comb begin
    depth_term_d = depth_term_q;
    delay_term_d = delay_term_q;
    next_delay_term_d = next_delay_term_q;
    if (active_q && !tick) begin
      depth_term_d = ((RES_W'(depth_q) + RES_W'(rel_q) + RES_W'(2)) << 11) + RES_W'(1024);
      delay_term_d = line_delay_term;
    end
    if (active_q && tick) begin
      next_delay_term_d = line_delay_term;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_term_q <= '0;
      delay_term_q <= '0;
      next_delay_term_q <= '0;
    end else begin
      depth_term_q <= depth_term_d;
      delay_term_q <= delay_term_d;
      next_delay_term_q <= next_delay_term_d;
    end
  end

  // LINE INITIALIZER
  logic init_busy;
  logic init_write;
  logic [PATH_W-1:0] init_index;
  lbf_dg_state_t init_state[2];
  logic init_fault;
  logic init_write_next;
  logic [PATH_W-1:0] init_index_next;
  lbf_dg_state_t init_state_next[2];
  logic init_fault_q;

  lbf_dg_init #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_init (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (init_start_q),
      .bank_i            (line_bank_q),
      .beam_i            (line_beam),
      .depth_i           (depth_q),
      .delay_term_i      (offset0_q),
      .elem_i            (elem_i),
      .busy_o            (init_busy),
      .write_valid_o     (init_write),
      .write_index_o     (init_index),
      .write_state_o     (init_state),
      .write_fault_o     (init_fault),
      .write_valid_next_o(init_write_next),
      .write_index_next_o(init_index_next),
      .write_state_next_o(init_state_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_fault_q <= 1'b0;
    else if (start) init_fault_q <= 1'b0;
    else if (init_fault) init_fault_q <= 1'b1;
  end

  // GROUP COPIES
  // Each group of eight channels reads the line and step terms, the step flag, the output
  // load and the initializer's start states from its own copy, because one register would
  // drive every tracker (about 500 loads), every window base or every output register
  // (8,192 flops at 128 channels).
  logic load_next;
  logic load_q;
  logic seed_next;
  logic seed_q;
  logic advance_next;
  logic advance_q;
  logic group_step[NUM_GROUPS];
  logic group_load[NUM_GROUPS];
  logic group_seed[NUM_GROUPS];
  logic group_advance[NUM_GROUPS];
  logic [RES_W-1:0] group_depth_term[NUM_GROUPS];
  logic signed [DELAY_W-1:0] group_delay_term[NUM_GROUPS];
  logic signed [DELAY_W-1:0] group_next_delay_term[NUM_GROUPS];
  logic [BASE_W-1:0] group_base_term[NUM_GROUPS];
  logic [GROUP_PATHS-1:0] group_write[NUM_GROUPS];
  lbf_dg_state_t group_state[NUM_GROUPS][2];

  assign load_next = tick && (fill_next || valid_next);

  // The window bases take m(0) in the period before the fill, after the initializer, and
  // follow the live beams from sample 1 on.
  assign seed_next = tick && active_q && rel_next == -REL_W'(SEED_LEAD);
  assign advance_next = tick && valid_next && index_next != 0;

  // WRITE DECODE
  // The low index bits are decoded once for all groups and the high bits once per group,
  // so no index bit drives a compare in every group.
  localparam int unsigned GROUP_PATH_W = $clog2(GROUP_PATHS);

  logic [GROUP_PATHS-1:0] write_slot_next;

  assign write_slot_next = GROUP_PATHS'(1) << init_index_next[GROUP_PATH_W-1:0];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_copy
    logic write_group_next;
    logic [GROUP_PATHS-1:0] write_next;
    logic [GROUP_PATHS-1:0] write_now;

    assign write_group_next = init_write_next && (init_index_next >> GROUP_PATH_W) == PATH_W'(g);
    assign write_next = write_group_next ? write_slot_next : '0;

    for (genvar k = 0; k < GROUP_PATHS; k++) begin : gen_write
      assign write_now[k] = init_write && init_index == PATH_W'(g * GROUP_PATHS + k);
    end

    lbf_dg_copy #(
        .PATHS(GROUP_PATHS)
    ) u_copy (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .step_i           (step_next),
        .load_i           (load_next),
        .seed_i           (seed_next),
        .advance_i        (advance_next),
        .depth_term_i     (depth_term_d),
        .delay_term_i     (delay_term_d),
        .next_delay_term_i(next_delay_term_d),
        .base_term_i      (base_term_d),
        .write_i          (write_next),
        .write_state_i    (init_state_next),
        .step_o           (group_step[g]),
        .load_o           (group_load[g]),
        .seed_o           (group_seed[g]),
        .advance_o        (group_advance[g]),
        .depth_term_o     (group_depth_term[g]),
        .delay_term_o     (group_delay_term[g]),
        .next_delay_term_o(group_next_delay_term[g]),
        .base_term_o      (group_base_term[g]),
        .write_o          (group_write[g]),
        .write_state_o    (group_state[g])
    );

    `LBF_ASSERT(a_copy_equal,
                group_step[g] == step_q && group_load[g] == load_q &&
                group_seed[g] == seed_q && group_advance[g] == advance_q &&
                group_depth_term[g] == depth_term_q && group_delay_term[g] == delay_term_q &&
                group_next_delay_term[g] == next_delay_term_q)
    `LBF_ASSERT(a_line_copy_equal, group_base_term[g] == base_term_q)
    `LBF_ASSERT(a_write_copy_equal, group_write[g] == write_now && group_state[g] == init_state)
  end

  // TRACKERS
  logic signed [DELAY_W-1:0] delay[NUM_CHANNELS][NUM_BEAMS];
  logic [NUM_BEAMS-1:0] fault[NUM_CHANNELS];
  logic [NUM_PATHS-1:0] new_fault;

  for (genvar p = 0; p < NUM_PATHS; p++) begin : gen_path
    logic signed [DELAY_W-1:0] path_delay[2];
    logic [1:0] path_fault;

    lbf_dg_tracker u_tracker (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .tick_i           (path_tick[p]),
        .step_i           (group_step[p/GROUP_PATHS]),
        .depth_term_i     (group_depth_term[p/GROUP_PATHS]),
        .delay_term_i     (group_delay_term[p/GROUP_PATHS]),
        .next_delay_term_i(group_next_delay_term[p/GROUP_PATHS]),
        .write_i          (group_write[p/GROUP_PATHS][p%GROUP_PATHS]),
        .write_state_i    (group_state[p/GROUP_PATHS]),
        .delay_o          (path_delay),
        .fault_o          (path_fault),
        .new_fault_o      (new_fault[p])
    );

    assign delay[p/2][2*(p%2)] = path_delay[0];
    assign delay[p/2][2*(p%2)+1] = path_delay[1];
    assign fault[p/2][2*(p%2)+:2] = path_fault;
  end

  // WINDOW BASES
  // The bases and taps load in the second cycle of a period. The line state that decides
  // it is stable from the tick cycle on, so the enables are registered there, once per
  // group.
  logic [BASE_W-1:0] base_q[NUM_CHANNELS];
  lbf_tap_sel_t tap_q[NUM_CHANNELS][NUM_BEAMS];
  logic signed [TAP_POS_W-1:0] position[NUM_CHANNELS][NUM_BEAMS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_channel
    lbf_dg_base u_base (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .seed_i     (group_seed[c/GROUP_CHANNELS]),
        .load_i     (group_load[c/GROUP_CHANNELS]),
        .advance_i  (group_advance[c/GROUP_CHANNELS]),
        .base_term_i(group_base_term[c/GROUP_CHANNELS]),
        .delay_i    (delay[c]),
        .fault_i    (fault[c]),
        .base_o     (base_q[c]),
        .tap_o      (tap_q[c]),
        .position_o (position[c])
    );
  end

  // FAULT PULSE
  // A step's two beams finish in the second cycle of one period and the first of the next,
  // so faults of the tick cycle join those of the cycle before.
  logic fault_pending_q;
  logic any_new_fault;

  assign any_new_fault = |new_fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fault_pending_q <= 1'b0;
    else if (tick) fault_pending_q <= fault_pending_q || any_new_fault;
    else fault_pending_q <= any_new_fault;
  end

  // OUTPUTS
  logic load;
  logic fill_q;
  logic valid_q;
  logic trk_fault_q;
  lbf_tag_t tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
      seed_q <= 1'b0;
      advance_q <= 1'b0;
    end else begin
      load_q <= load_next;
      seed_q <= seed_next;
      advance_q <= advance_next;
    end
  end

  assign load = !tick && (fill_next || valid_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= 1'b0;
      valid_q <= 1'b0;
      trk_fault_q <= 1'b0;
      tag_q <= '0;
    end else if (tick) begin
      fill_q  <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      fill_q <= fill_next;
      valid_q <= valid_next;
      trk_fault_q <= valid_next && (fault_pending_q || (index_next == 0 && init_fault_q));
      if (load) begin
        tag_q <= '{
            slot: slot_q,
            index: index_next,
            first: index_next == 0,
            last: valid_next && index_next == INDEX_W'(samples_q - 1'b1)
        };
      end
    end
  end

  assign dg_fill_o = fill_q;
  assign dg_valid_o = valid_q;
  assign dg_tag_o = tag_q;
  assign dg_base_o = base_q;
  assign dg_tap_o = tap_q;
  assign dg_trk_fault_o = trk_fault_q;

  // ASSERTIONS
  `LBF_ASSERT(a_tick_copy, tick == tb_i.tick)
  `LBF_ASSERT(a_load_ahead, load_q == load)
  `LBF_ASSERT(a_step_ahead, step_q == step)
  `LBF_ASSERT(a_line_bank, active_q |-> line_bank_q == line_bank)
  `LBF_ASSERT(a_valid_tick, dg_valid_o |-> tick)
  `LBF_ASSERT(a_fill_tick, dg_fill_o |-> tick)
  `LBF_ASSERT(a_fill_or_valid, !(dg_fill_o && dg_valid_o))
  `LBF_ASSERT(a_one_waiting, admit_valid_i |-> !pending_q)
  `LBF_ASSERT(a_start_free, pending_q && !tick && until_start == '1 |-> !active_q)
  `LBF_ASSERT(a_slot_held, active_q |-> slot_valid_i[slot_q])
  `LBF_ASSERT(a_init_before_seed, seed_q |-> !init_busy)
  `LBF_ASSERT(a_init_in_gap, init_start_q |-> rel_q == -REL_W'(INIT_LEAD))
  `LBF_ASSERT_KNOWN(a_valid_known, dg_valid_o)
  `LBF_ASSERT_KNOWN(a_fill_known, dg_fill_o)

`ifndef SYNTHESIS
  // Read positions move forward by at most one sample per output sample. The window bases
  // check their own steps.
  logic signed [TAP_POS_W-1:0] last_position_q[NUM_CHANNELS][NUM_BEAMS];

  always_ff @(posedge clk_i) begin
    if (!tick && valid_next) last_position_q <= position;
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_advance
    for (genvar b = 0; b < NUM_BEAMS; b++) begin : gen_beam
      `LBF_ASSERT(a_position_advance,
                  !tick && valid_next && index_next != 0 |->
                  position[c][b] - last_position_q[c][b] inside {0, 1})
    end
  end
`endif

endmodule
