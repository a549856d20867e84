// Aperture and apodization weights per channel-beam.
module lbf_apod
  import lbf_pkg::*;
  import lbf_apod_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic tick_next_i,
    input logic [NUM_SLOTS-1:0] slot_valid_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic [NUM_CHANNELS-1:0] dead_mask_i[NUM_SLOTS],
    input logic admit_valid_i,
    input logic [SLOT_W-1:0] admit_slot_i,
    input lbf_point_t elem_i[NUM_BANKS][NUM_CHANNELS],
    input logic [APOD_W-1:0] apod_i[NUM_BANKS][APOD_TABLE_LEN],
    input lbf_bank_regs_t bank_regs_i[NUM_BANKS],
    output logic ap_valid_o,
    output lbf_tag_t ap_tag_o,
    output logic [APOD_W-1:0] ap_weight_o[NUM_CHANNELS][NUM_BEAMS],
    output logic [NUM_BEAMS-1:0] ap_active_o[NUM_CHANNELS]
);

  `include "lbf_assert.svh"

  localparam int unsigned NUM_PAIRS = 2 * NUM_CHANNELS;
  localparam int unsigned PAIR_W = $clog2(NUM_PAIRS);
  localparam logic [PERIOD_W-1:0] INIT_LEAD = PERIOD_W'(FRONT_GAP);

  // LINE QUEUE
  // The line in work and at most one admitted line waiting behind it. A line is done in the
  // tick cycle of its last sample, after the last table read, so that the registered
  // constants of the next line are ready for an initializer start right after that sample.
  logic cur_valid_q;
  logic [SLOT_W-1:0] cur_slot_q;
  logic next_valid_q;
  logic [SLOT_W-1:0] next_slot_q;
  logic line_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      cur_slot_q   <= '0;
      next_valid_q <= 1'b0;
      next_slot_q  <= '0;
    end else if (line_end) begin
      cur_valid_q  <= next_valid_q || admit_valid_i;
      cur_slot_q   <= next_valid_q ? next_slot_q : admit_slot_i;
      next_valid_q <= next_valid_q && admit_valid_i;
      next_slot_q  <= admit_slot_i;
    end else if (admit_valid_i) begin
      if (!cur_valid_q) begin
        cur_valid_q <= 1'b1;
        cur_slot_q  <= admit_slot_i;
      end else begin
        next_valid_q <= 1'b1;
        next_slot_q  <= admit_slot_i;
      end
    end
  end

  // LINE CONSTANTS
  lbf_desc_t desc;
  logic [0:0] bank;
  logic uniform;
  logic [AP_SLOPE_W-1:0] slope;
  logic [PERIOD_W-1:0] first_period;
  logic [PERIOD_W-1:0] offset;  // period relative to sample 0
  logic [PERIOD_W-1:0] offset_next;
  logic [PERIOD_W-1:0] num_samples;

  always_comb begin
    desc = desc_i[cur_slot_q];
    bank = desc.bank[0];
    uniform = desc.bank == BANK_SELFTEST;
    slope = uniform ? '0 : bank_regs_i[bank].aperture_slope;
    first_period = desc.fire_period + PERIOD_W'(desc.entry.latency) - PERIOD_W'(FE_LEAD);
    offset = tb_i.period - first_period;
    offset_next = offset + 1'b1;
    num_samples = PERIOD_W'(desc.entry.num_samples);
  end

  logic unused_fields;
  assign unused_fields = ^{desc.num_blocks, desc.generation, desc.line_index};

  // The bank and descriptor of a line are stable long before its initializer starts. The
  // line table and the element select take the registered bank, because the bank selects
  // several thousand bits at 128 channels.
  logic [0:0] bank_q;
  logic uniform_q;
  logic [AP_SLOPE_W-1:0] slope_q;
  logic [AP_RES_W-1:0] start_width_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
      uniform_q <= 1'b0;
      slope_q <= '0;
      start_width_q <= '0;
    end else begin
      bank_q <= bank;
      uniform_q <= uniform;
      slope_q <= slope;
      start_width_q <= AP_RES_W'(bank_regs_i[bank].start_depth) * AP_RES_W'(slope);
    end
  end

  // SCHEDULE
  // Flags are decided a cycle ahead so that the fan-out to the datapaths starts at
  // flip-flops. A tick cycle is followed by the second cycle of the same period.
  logic tick_q;
  logic tick;
  logic [PERIOD_W-1:0] ahead;  // offset of the coming cycle
  logic [PERIOD_W-1:0] ahead_next;
  logic init_start_q;
  logic in_line_q;
  logic present_q;
  logic step_q;

  // The schedule, every datapath pair and every lookup unit take the tick from their own
  // copies, so that no flop drives them all.
  logic tick_change;

  assign tick_change = tick_next_i ^ tb_i.tick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tick_q <= 1'b0;
    else tick_q <= tick_q ^ tick_change;
  end

  assign tick = tick_q;

  always_comb begin
    ahead = tick ? offset : offset_next;
    ahead_next = ahead + 1'b1;
    line_end = cur_valid_q && tick && offset == num_samples - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_start_q <= 1'b0;
      in_line_q <= 1'b0;
      present_q <= 1'b0;
      step_q <= 1'b0;
    end else begin
      init_start_q <= cur_valid_q && !tick && ahead == -INIT_LEAD;
      in_line_q <= cur_valid_q && !line_end && ahead_next <= num_samples;
      present_q <= cur_valid_q && tick && ahead_next < num_samples;
      step_q <= cur_valid_q && !line_end && ahead_next <= num_samples && (tick || ahead_next != '0);
    end
  end

  // REFRESH SCHEDULE
  // The read of the coming cycle serves refresh sample s = offset + 1 of this cycle: the
  // second beam in the second cycle of period P0 + s - 1, the first beam in the tick cycle
  // of P0 + s. Samples -3 to N - 1 are read, and -3 to -1 read the start state as sample 0.
  localparam logic [PERIOD_W-1:0] EARLY_READS = PERIOD_W'(AP_PHASES - 1);

  logic read_window;
  logic [AP_PHASE_W-1:0] read_phase;
  logic [AP_PHASE_W-1:0] read_phase_q;
  logic [AP_PHASES-1:0] refresh_first_q;
  logic [AP_PHASES-1:0] refresh_second_q;
  logic [AP_PHASES-1:0] enter_second_allowed;

  always_comb begin
    read_window = cur_valid_q && offset_next + EARLY_READS < num_samples + EARLY_READS;
    read_phase  = offset_next[AP_PHASE_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_phase_q <= '0;
      refresh_first_q <= '0;
      refresh_second_q <= '0;
    end else begin
      read_phase_q <= read_phase;
      for (int j = 0; j < AP_PHASES; j++) begin
        refresh_first_q[j]  <= read_window && !tick && read_phase == AP_PHASE_W'(j);
        refresh_second_q[j] <= read_window && tick && read_phase == AP_PHASE_W'(j);
      end
    end
  end

  // The second beam may enter in a tick cycle that follows no refresh of its phase.
  logic [AP_PHASES-1:0] refreshed_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) refreshed_second_q <= '0;
    else refreshed_second_q <= refresh_second_q;
  end

  assign enter_second_allowed = tick ? ~refreshed_second_q : '0;

  // All weight registers are cleared in the tick cycle of period P0 - 8, after the flags of
  // sample 0 have settled and before the first refresh.
  localparam logic [PERIOD_W-1:0] CLEAR_LEAD = PERIOD_W'(8);

  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) clear_q <= 1'b0;
    else clear_q <= cur_valid_q && !tick && ahead == -CLEAR_LEAD;
  end

  // LINE TABLE
  // The self-test bank reads only the edge entry, at 0x8000.
  localparam logic [APOD_W-1:0] UNIT_WEIGHT = APOD_W'(1 << (APOD_W - 1));

  logic [APOD_W-1:0] line_table[APOD_TABLE_LEN];

  always_comb begin
    line_table = apod_i[bank_q];
    if (uniform_q) line_table[APOD_TABLE_LEN-1] = UNIT_WEIGHT;
  end

  // APERTURE WIDTH
  // W(n + 1) and W(n + 2) in period P0 + n, for the first and the second beam. Both
  // registers go to every datapath pair, which selects with its own tick copy, so that no
  // gate drives the width to all pairs.
  logic [AP_RES_W-1:0] width_q;
  logic [AP_RES_W-1:0] width_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q <= '0;
      width_second_q <= '0;
    end else if (init_start_q) begin
      width_q <= start_width_q;
      width_second_q <= start_width_q + AP_RES_W'(slope_q);
    end else if (in_line_q && !tick) begin
      width_q <= width_second_q;
      width_second_q <= width_second_q + AP_RES_W'(slope_q);
    end
  end

  // LINE INITIALIZER
  logic init_busy;
  logic init_write;
  logic [PAIR_W-1:0] init_pair;
  lbf_ap_state_t init_state[2];

  lbf_apod_init #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_init (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (init_start_q),
      .uniform_i    (uniform_q),
      .elem_i       (elem_i[bank_q]),
      .beam_i       (desc.entry.beam),
      .width_i      (start_width_q),
      .slope_i      (slope_q),
      .busy_o       (init_busy),
      .write_o      (init_write),
      .write_pair_o (init_pair),
      .write_state_o(init_state)
  );

  // DATAPATH PAIRS
  // Datapath 2 c + h serves beams 2 h and 2 h + 1 of channel c and has refresh phase
  // 2 (c mod 2) + h, so lookup u serves the four datapaths of channels 2 u and 2 u + 1.
  localparam int unsigned NUM_LOOKUPS = NUM_CHANNELS / 2;

  logic [NUM_CHANNELS-1:0] dead;
  logic [NUM_PAIRS-1:0] pair_tick;  // a lookup unit takes the copy of its phase 0 pair
  logic unused_pair_tick;
  logic [AP_INDEX_W-1:0] pair_index[NUM_PAIRS];
  logic [1:0] pair_flag[NUM_PAIRS];
  logic [NUM_PAIRS-1:0] pair_next_flag;
  logic [NUM_PAIRS-1:0] pair_hold_flag;

  assign dead = dead_mask_i[cur_slot_q];
  assign unused_pair_tick = ^pair_tick;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_channel
    for (genvar h = 0; h < 2; h++) begin : gen_pair
      lbf_apod_pair u_pair (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .tick_change_i (tick_change),
          .step_i        (step_q),
          .width_first_i (width_q),
          .width_second_i(width_second_q),
          .slope_i       (slope_q),
          .load_i        (init_write && init_pair == PAIR_W'(2 * c + h)),
          .load_state_i  (init_state),
          .present_i     (present_q),
          .dead_i        (dead[c]),
          .tick_o        (pair_tick[2*c+h]),
          .index_o       (pair_index[2*c+h]),
          .flag_o        (pair_flag[2*c+h]),
          .next_flag_o   (pair_next_flag[2*c+h]),
          .hold_flag_o   (pair_hold_flag[2*c+h])
      );

      assign ap_active_o[c][2*h+:2] = pair_flag[2*c+h];
    end
  end

  // LOOKUPS
  for (genvar u = 0; u < NUM_LOOKUPS; u++) begin : gen_lookup
    logic [APOD_W-1:0] weight[AP_PHASES][2];

    lbf_apod_lookup u_lookup (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .tick_i            (pair_tick[AP_PHASES*u]),
        .clear_i           (clear_q),
        .read_phase_i      (read_phase_q),
        .refresh_first_i   (refresh_first_q),
        .refresh_second_i  (refresh_second_q),
        .enter_second_allowed_i(enter_second_allowed),
        .table_i           (line_table),
        .index_i           (pair_index[AP_PHASES*u+:AP_PHASES]),
        .flag_i            (pair_flag[AP_PHASES*u+:AP_PHASES]),
        .next_flag_i       (pair_next_flag[AP_PHASES*u+:AP_PHASES]),
        .hold_flag_i       (pair_hold_flag[AP_PHASES*u+:AP_PHASES]),
        .weight_o          (weight)
    );

    for (genvar j = 0; j < AP_PHASES; j++) begin : gen_beams
      assign ap_weight_o[2*u+j/2][2*(j%2)]   = weight[j][0];
      assign ap_weight_o[2*u+j/2][2*(j%2)+1] = weight[j][1];
    end
  end

  // OUTPUT STREAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ap_valid_o <= 1'b0;
      ap_tag_o   <= '0;
    end else begin
      ap_valid_o <= present_q && !tick;
      if (present_q && !tick) begin
        ap_tag_o.slot  <= cur_slot_q;
        ap_tag_o.index <= INDEX_W'(offset_next);
        ap_tag_o.first <= offset_next == '0;
        ap_tag_o.last  <= offset_next == num_samples - 1'b1;
      end
    end
  end

  // ASSERTIONS
  `LBF_ASSERT(a_tick_copy, tick_q == tb_i.tick)
  `LBF_ASSERT(a_valid_in_tick, ap_valid_o |-> tick)
  `LBF_ASSERT(a_one_waiting, admit_valid_i && !line_end |-> !(cur_valid_q && next_valid_q))
  `LBF_ASSERT(a_slot_valid, cur_valid_q |-> slot_valid_i[cur_slot_q])
  `LBF_ASSERT(a_init_in_time, in_line_q |-> !init_busy && !init_write)
  `LBF_ASSERT(a_flags_in_their_cycle, present_q |-> !tick)
  `LBF_ASSERT(a_no_read_in_init, |{refresh_first_q, refresh_second_q} |-> !init_busy && !init_write)
  `LBF_ASSERT(a_no_clear_in_init, clear_q |-> !init_busy && !init_write)
  `LBF_ASSERT(a_bank_settled,
              init_start_q || init_busy || |{refresh_first_q, refresh_second_q} |-> bank_q == bank)

endmodule
