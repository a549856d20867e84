// Cascade: fixed-latency delay of our sums, partner FIFO, tag and index matching.
module lbf_cascade
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic admit_valid_i,
    input logic [SLOT_W-1:0] admit_slot_i,
    input logic [CAS_K_W-1:0] cas_k_i,
    input logic cas_enable_i,

    // our sums
    input logic bf_valid_i,
    input lbf_tag_t bf_tag_i,
    input logic [NUM_BEAMS-1:0][SUM_W-1:0] bf_sum_i,

    // partner
    input logic cas_valid_i,
    input logic cas_first_i,
    input logic [CAS_TAG_W-1:0] cas_tag_i,
    input logic [NUM_BEAMS-1:0][SUM_W-1:0] cas_sum_i,

    // to the framer
    output logic out_valid_o,
    output lbf_tag_t out_tag_o,
    output logic [NUM_BEAMS-1:0][SUM_W-1:0] out_sum_o,

    // to the next chip
    output logic cas_valid_o,
    output logic cas_first_o,
    output logic [CAS_TAG_W-1:0] cas_tag_o,
    output logic [NUM_BEAMS-1:0][SUM_W-1:0] cas_sum_o,

    // line status and counter events
    output logic status_valid_o,
    output logic [SLOT_W-1:0] status_slot_o,
    output lbf_cas_status_t status_o,
    output logic late_event_o,
    output logic mismatch_event_o,
    output logic stale_event_o,
    output logic overflow_event_o
);

  `include "lbf_assert.svh"

  localparam int unsigned DELAY_DEPTH = CAS_K_MAX + CAS_LEAD;
  localparam int unsigned DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam int unsigned SUMS_W = NUM_BEAMS * SUM_W;
  localparam int unsigned DELAY_W = $bits(lbf_tag_t) + SUMS_W;
  localparam int unsigned REC_W = $clog2(CAS_RECORDS);
  localparam int unsigned FIFO_W = SUMS_W + CAS_INDEX_W + REC_W;
  localparam int unsigned FIFO_PTR_W = $clog2(CAS_FIFO_DEPTH) + 1;
  localparam logic [CAS_INDEX_W-1:0] INDEX_MAX = '1;

  typedef logic [NUM_BEAMS-1:0][SUM_W-1:0] sums_t;

  typedef struct packed {
    sums_t sum;
    logic [CAS_INDEX_W-1:0] index;
    logic [REC_W-1:0] rec;
  } fifo_word_t;

  localparam int unsigned GEN_LOW_W = CAS_TAG_W - LINE_INDEX_W;

  function automatic logic [SUM_W-1:0] add_sat(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b);
    logic [SUM_W:0] sum;
    sum = {a[SUM_W-1], a} + {b[SUM_W-1], b};
    if (sum[SUM_W] != sum[SUM_W-1]) begin
      return {sum[SUM_W], {(SUM_W - 1) {!sum[SUM_W]}}};
    end
    return sum[SUM_W-1:0];
  endfunction

  // OUR OWN SUMS TO THE NEXT CHIP
  lbf_desc_t bf_desc;
  logic bf_selftest;

  assign bf_desc = desc_i[bf_tag_i.slot];
  assign bf_selftest = bf_desc.bank == BANK_SELFTEST;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_valid_o <= 1'b0;
      cas_first_o <= 1'b0;
      cas_tag_o   <= '0;
      cas_sum_o   <= '0;
    end else begin
      cas_valid_o <= bf_valid_i && !bf_selftest;
      cas_first_o <= bf_valid_i && !bf_selftest && bf_tag_i.first;
      if (bf_valid_i && !bf_selftest) begin
        cas_tag_o <= {bf_desc.generation[GEN_LOW_W-1:0], bf_desc.line_index};
        cas_sum_o <= bf_sum_i;
      end
    end
  end

  // DELAY LINE
  // Written at the tick of period P and read at the tick of P + K + 1, so the word is in
  // the read register in the second cycle of that period, the evaluation cycle.
  logic [DELAY_ADDR_W-1:0] wr_ptr_q;
  logic [DELAY_ADDR_W-1:0] rd_ptr;
  logic [DELAY_ADDR_W:0] rd_back;
  logic [CAS_K_MAX:0] valid_line_q;
  logic eval_q;
  logic [DELAY_W-1:0] delay_rdata;

  assign rd_back = {1'b0, wr_ptr_q} - (DELAY_ADDR_W + 1)'(cas_k_i) - 1'b1;
  assign rd_ptr = rd_back[DELAY_ADDR_W] ? DELAY_ADDR_W'(rd_back + (DELAY_ADDR_W + 1)'(DELAY_DEPTH))
                                        : rd_back[DELAY_ADDR_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      valid_line_q <= '0;
      eval_q <= 1'b0;
    end else begin
      eval_q <= tb_i.tick && valid_line_q[cas_k_i];
      if (tb_i.tick) begin
        wr_ptr_q <= (wr_ptr_q == DELAY_ADDR_W'(DELAY_DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
        valid_line_q <= {valid_line_q[CAS_K_MAX-1:0], bf_valid_i};
      end
    end
  end

  lbf_sram_2p #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(DELAY_W)
  ) u_delay (
      .clk_i  (clk_i),
      .we_i   (bf_valid_i),
      .waddr_i(wr_ptr_q),
      .wdata_i({bf_tag_i, bf_sum_i}),
      .re_i   (tb_i.tick),
      .raddr_i(rd_ptr),
      .rdata_o(delay_rdata)
  );

  lbf_tag_t our_tag;
  sums_t our_sum;
  lbf_desc_t our_desc;

  assign {our_tag, our_sum} = delay_rdata;
  assign our_desc = desc_i[our_tag.slot];

  // PARTNER INPUT REGISTER
  logic in_valid_q;
  logic in_first_q;
  logic in_tick_q;
  logic [CAS_TAG_W-1:0] in_tag_q;
  sums_t in_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_tick_q  <= 1'b0;
    end else begin
      in_valid_q <= cas_enable_i && cas_valid_i;
      in_first_q <= cas_first_i;
      in_tick_q  <= tb_i.tick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cas_valid_i) begin
      in_tag_q <= cas_tag_i;
      in_sum_q <= cas_sum_i;
    end
  end

  // PARTNER SAMPLE INDEX, counted in periods from the line's first sample
  logic [CAS_INDEX_W-1:0] run_q;
  logic [CAS_INDEX_W-1:0] in_index;
  logic in_line_start;

  assign in_line_start = cas_enable_i && in_valid_q && in_first_q;

  always_comb begin
    if (in_line_start) in_index = '0;
    else if (in_tick_q && run_q != INDEX_MAX) in_index = run_q + 1'b1;
    else in_index = run_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= INDEX_MAX;
    end else begin
      run_q <= in_index;
    end
  end

  // LINE RECORDS
  logic [CAS_RECORDS-1:0] rec_valid_q;
  logic [SLOT_W-1:0] rec_slot_q[CAS_RECORDS];
  logic [CAS_TAG_W-1:0] rec_tag_q[CAS_RECORDS];
  logic [NSAMP_W-1:0] rec_samples_q[CAS_RECORDS];
  logic [CAS_RECORDS-1:0] rec_selftest_q;
  logic [CAS_RECORDS-1:0] rec_started_q;
  logic [CAS_RECORDS-1:0] rec_ended_q;
  logic [CAS_RECORDS-1:0] rec_failed_q;
  logic [CAS_RECORDS-1:0] rec_bound_q;
  logic [CAS_RECORDS-1:0] rec_cut_q;
  logic [CAS_RECORDS-1:0] rec_late_q;
  logic [CAS_RECORDS-1:0] rec_mismatch_q;
  logic [REC_W-1:0] adm_ptr_q;

  // PARTNER LINE CLASSIFICATION
  logic [CAS_RECORDS-1:0] tag_hit;
  logic [CAS_RECORDS-1:0] bindable;
  logic [CAS_RECORDS-1:0] stale_hit;
  logic [CAS_RECORDS-1:0] waiting;
  logic [CAS_RECORDS-1:0] rec_open;
  logic [REC_W-1:0] bind_rec;
  logic do_bind;
  logic do_stale;
  logic do_mismatch;

  always_comb begin
    for (int r = 0; r < CAS_RECORDS; r++) begin
      tag_hit[r] = rec_valid_q[r] && !rec_selftest_q[r] && rec_tag_q[r] == in_tag_q;
      bindable[r] = tag_hit[r] && !rec_bound_q[r] && !rec_started_q[r];
      stale_hit[r] = tag_hit[r] && rec_bound_q[r];
      waiting[r] = rec_valid_q[r] && !rec_selftest_q[r] && !rec_started_q[r] && !rec_bound_q[r];
      rec_open[r] = rec_valid_q[r] && !rec_ended_q[r] && !rec_failed_q[r] && !rec_cut_q[r];
    end
    bind_rec = '0;
    for (int r = CAS_RECORDS - 1; r >= 0; r--) begin
      if (bindable[r]) bind_rec = REC_W'(r);
    end
  end

  assign do_bind = in_line_start && |bindable;
  assign do_stale = in_line_start && !(|bindable) && |stale_hit;
  assign do_mismatch = in_line_start && !(|tag_hit);

  // PARTNER SAMPLE ACCEPTANCE
  logic bind_valid_q;
  logic [REC_W-1:0] bind_rec_q;
  logic [REC_W-1:0] in_rec;
  logic in_bound;
  logic in_wanted;
  logic fifo_full;
  logic fifo_push;
  logic cut;

  assign in_rec = in_line_start ? bind_rec : bind_rec_q;
  assign in_bound = in_line_start ? do_bind : cas_enable_i && in_valid_q && bind_valid_q;
  assign in_wanted = in_bound && rec_open[in_rec] &&
      in_index < CAS_INDEX_W'(rec_samples_q[in_rec]);
  assign fifo_push = in_wanted && !fifo_full;
  assign cut = in_wanted && fifo_full;

  // FIFO
  fifo_word_t push_word;
  fifo_word_t head;
  logic head_valid;
  logic fifo_pop;
  logic [FIFO_PTR_W-1:0] fifo_count;

  assign push_word = '{sum: in_sum_q, index: in_index, rec: in_rec};

  lbf_cascade_fifo #(
      .DEPTH(CAS_FIFO_DEPTH),
      .WIDTH(FIFO_W)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (!cas_enable_i),
      .push_i      (fifo_push),
      .push_data_i (push_word),
      .pop_i       (fifo_pop),
      .head_valid_o(head_valid),
      .head_data_o (head),
      .full_o      (fifo_full),
      .count_o     (fifo_count)
  );

  // EVALUATION, in the second cycle of period F + L + K + n + 1
  logic [CAS_RECORDS-1:0] cur_hit;
  logic [REC_W-1:0] cur;
  logic cur_found;
  logic partner_on;
  logic head_match;
  logic add;
  logic miss;
  logic late;
  logic head_dead;
  sums_t out_sum;

  always_comb begin
    cur = '0;
    for (int r = 0; r < CAS_RECORDS; r++) begin
      cur_hit[r] = rec_valid_q[r] && !rec_ended_q[r] && rec_slot_q[r] == our_tag.slot;
    end
    for (int r = CAS_RECORDS - 1; r >= 0; r--) begin
      if (cur_hit[r]) cur = REC_W'(r);
    end
  end

  assign cur_found = |cur_hit;
  assign partner_on = cas_enable_i && cur_found && !rec_selftest_q[cur];
  assign head_match = head_valid && head.rec == cur &&
      head.index == CAS_INDEX_W'(our_tag.index);
  assign add = eval_q && partner_on && !rec_failed_q[cur] && head_match;
  assign miss = eval_q && partner_on && !rec_failed_q[cur] && !head_match;
  assign late = miss && !rec_mismatch_q[cur] && !rec_cut_q[cur];

  assign head_dead = !rec_valid_q[head.rec] || rec_ended_q[head.rec] ||
      rec_failed_q[head.rec];
  assign fifo_pop = cas_enable_i && (add || (head_valid && head_dead));

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      out_sum[b] = add ? add_sat(our_sum[b], head.sum[b]) : our_sum[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_tag_o   <= '0;
      out_sum_o   <= '0;
    end else begin
      out_valid_o <= eval_q;
      if (eval_q) begin
        out_tag_o <= our_tag;
        out_sum_o <= out_sum;
      end
    end
  end

  // RECORD AND BINDING STATE
  lbf_desc_t admit_desc;

  assign admit_desc = desc_i[admit_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_slot_q <= '{default: '0};
      rec_tag_q <= '{default: '0};
      rec_samples_q <= '{default: '0};
      rec_selftest_q <= '0;
      rec_started_q <= '0;
      rec_ended_q <= '0;
      rec_failed_q <= '0;
      rec_bound_q <= '0;
      rec_cut_q <= '0;
      rec_late_q <= '0;
      rec_mismatch_q <= '0;
      adm_ptr_q <= '0;
      bind_valid_q <= 1'b0;
      bind_rec_q <= '0;
    end else begin
      // partner lines
      if (in_line_start) begin
        bind_valid_q <= do_bind;
        bind_rec_q <= bind_rec;
      end
      if (do_bind) rec_bound_q[bind_rec] <= 1'b1;
      if (do_mismatch) rec_mismatch_q <= rec_mismatch_q | waiting;
      if (cut) begin
        rec_cut_q[in_rec] <= 1'b1;
        bind_valid_q <= 1'b0;
      end

      // our samples
      if (eval_q && cur_found) begin
        if (our_tag.first) rec_started_q[cur] <= 1'b1;
        if (our_tag.last) rec_ended_q[cur] <= 1'b1;
      end
      if (miss) rec_failed_q[cur] <= 1'b1;
      if (late) rec_late_q[cur] <= 1'b1;

      // admission, which replaces the oldest record
      if (admit_valid_i) begin
        rec_valid_q[adm_ptr_q] <= 1'b1;
        rec_slot_q[adm_ptr_q] <= admit_slot_i;
        rec_tag_q[adm_ptr_q] <= {admit_desc.generation[GEN_LOW_W-1:0], admit_desc.line_index};
        rec_samples_q[adm_ptr_q] <= admit_desc.entry.num_samples;
        rec_selftest_q[adm_ptr_q] <= admit_desc.bank == BANK_SELFTEST;
        rec_started_q[adm_ptr_q] <= 1'b0;
        rec_ended_q[adm_ptr_q] <= 1'b0;
        rec_failed_q[adm_ptr_q] <= 1'b0;
        rec_bound_q[adm_ptr_q] <= 1'b0;
        rec_cut_q[adm_ptr_q] <= 1'b0;
        rec_late_q[adm_ptr_q] <= 1'b0;
        rec_mismatch_q[adm_ptr_q] <= 1'b0;
        adm_ptr_q <= adm_ptr_q + 1'b1;
        if (!in_line_start && bind_rec_q == adm_ptr_q) bind_valid_q <= 1'b0;
      end
      if (!cas_enable_i) bind_valid_q <= 1'b0;
    end
  end

  // LINE STATUS AND EVENTS
  logic status_q;
  logic [REC_W-1:0] status_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= 1'b0;
      status_rec_q <= '0;
      late_event_o <= 1'b0;
      mismatch_event_o <= 1'b0;
      stale_event_o <= 1'b0;
      overflow_event_o <= 1'b0;
    end else begin
      status_q <= eval_q && cur_found && our_tag.last;
      if (eval_q) status_rec_q <= cur;
      late_event_o <= late;
      mismatch_event_o <= do_mismatch;
      stale_event_o <= do_stale;
      overflow_event_o <= cut;
    end
  end

  assign status_valid_o = status_q;
  assign status_slot_o = rec_slot_q[status_rec_q];
  assign status_o = '{
          overflow: rec_cut_q[status_rec_q],
          mismatch: rec_mismatch_q[status_rec_q],
          late: rec_late_q[status_rec_q]
      };

  // Only a few fields of each descriptor are read.
  logic unused_desc;
  assign unused_desc = ^{bf_desc, our_desc, admit_desc};

  // ASSERTIONS
  logic [PERIOD_W-1:0] out_expected;

  assign out_expected = desc_i[out_tag_o.slot].fire_period +
      PERIOD_W'(desc_i[out_tag_o.slot].entry.latency) + PERIOD_W'(cas_k_i) +
      PERIOD_W'(CAS_LEAD) + PERIOD_W'(out_tag_o.index);

  `LBF_ASSERT(a_k_in_range, cas_k_i <= CAS_K_W'(CAS_K_MAX))
  `LBF_ASSERT(a_bf_on_tick, bf_valid_i |-> tb_i.tick)
  `LBF_ASSERT(a_fixed_latency, out_valid_o |-> tb_i.tick && tb_i.period == out_expected)
  `LBF_ASSERT(a_line_known, eval_q |-> cur_found && $onehot(cur_hit))
  `LBF_ASSERT(a_add_on_match,
              add |-> head.rec == cur &&
              rec_tag_q[cur] == {our_desc.generation[GEN_LOW_W-1:0], our_desc.line_index} &&
              head.index == CAS_INDEX_W'(our_tag.index) && rec_bound_q[cur])
  `LBF_ASSERT(a_one_waiting_line, $onehot0(waiting))
  `LBF_ASSERT(a_one_bind, $onehot0(bindable))
  `LBF_ASSERT(a_replace_ended, admit_valid_i |-> !rec_valid_q[adm_ptr_q] ||
              rec_ended_q[adm_ptr_q])
  `LBF_ASSERT(a_push_open, fifo_push |-> rec_open[in_rec])
  `LBF_ASSERT(a_fifo_count, fifo_count <= FIFO_PTR_W'(CAS_FIFO_DEPTH))
  `LBF_ASSERT(a_fifo_push_room, fifo_push |-> !fifo_full)
  `LBF_ASSERT(a_fifo_pop_head, fifo_pop |-> head_valid && (add || head_dead))
  `LBF_ASSERT(a_fifo_idle_disabled, !cas_enable_i |-> !fifo_push && !fifo_pop)
  `LBF_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `LBF_ASSERT_KNOWN(a_cas_valid_known, cas_valid_o)
  `LBF_ASSERT_KNOWN_IF(a_bf_known, bf_valid_i, {bf_tag_i, bf_sum_i})

`ifdef FORMAL
  // FORMAL PROPERTIES, the FIFO contract above in the form the proof tools accept
  always_comb begin
    if (rst_ni) begin
      if (fifo_push) assert (!fifo_full && rec_open[in_rec]);
      if (fifo_pop) assert (head_valid && (add || head_dead));
      if (!cas_enable_i) assert (!fifo_push && !fifo_pop);
      if (add) assert (head.rec == cur && head.index == CAS_INDEX_W'(our_tag.index));
    end
  end
`endif

  // COVER POINTS
  `LBF_COVER(c_add, add)
  `LBF_COVER(c_late, late)
  `LBF_COVER(c_cut, cut)
  `LBF_COVER(c_stale, do_stale)
  `LBF_COVER(c_mismatch, do_mismatch)

endmodule
