// Unit testbench of the cascade: scheduled lines and partner cases, traced for check_cascade.py.
module tb_cascade;
  import lbf_pkg::*;

  localparam int LATENCY = 100;  // L of every test line, periods
  localparam int ADMIT_DELAY = 8;  // fire to admission, cycles

  typedef logic [NUM_BEAMS-1:0][SUM_W-1:0] sums_t;

  typedef struct {
    bit first;
    logic [CAS_TAG_W-1:0] tag;
    sums_t sum;
  } partner_t;

  typedef struct {
    lbf_tag_t tag;
    sums_t sum;
  } ours_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  lbf_timebase_t tb;
  lbf_desc_t desc[NUM_SLOTS];
  logic admit_valid;
  logic [SLOT_W-1:0] admit_slot;
  logic [CAS_K_W-1:0] cas_k;
  logic cas_enable;
  logic bf_valid;
  lbf_tag_t bf_tag;
  sums_t bf_sum;
  logic cas_valid_i;
  logic cas_first_i;
  logic [CAS_TAG_W-1:0] cas_tag_i;
  sums_t cas_sum_i;
  logic out_valid;
  lbf_tag_t out_tag;
  sums_t out_sum;
  logic cas_valid_o;
  logic cas_first_o;
  logic [CAS_TAG_W-1:0] cas_tag_o;
  sums_t cas_sum_o;
  logic status_valid;
  logic [SLOT_W-1:0] status_slot;
  lbf_cas_status_t status;
  logic late_event;
  logic mismatch_event;
  logic stale_event;
  logic overflow_event;

  always #5 clk = ~clk;

  lbf_cascade u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tb_i            (tb),
      .desc_i          (desc),
      .admit_valid_i   (admit_valid),
      .admit_slot_i    (admit_slot),
      .cas_k_i         (cas_k),
      .cas_enable_i    (cas_enable),
      .bf_valid_i      (bf_valid),
      .bf_tag_i        (bf_tag),
      .bf_sum_i        (bf_sum),
      .cas_valid_i     (cas_valid_i),
      .cas_first_i     (cas_first_i),
      .cas_tag_i       (cas_tag_i),
      .cas_sum_i       (cas_sum_i),
      .out_valid_o     (out_valid),
      .out_tag_o       (out_tag),
      .out_sum_o       (out_sum),
      .cas_valid_o     (cas_valid_o),
      .cas_first_o     (cas_first_o),
      .cas_tag_o       (cas_tag_o),
      .cas_sum_o       (cas_sum_o),
      .status_valid_o  (status_valid),
      .status_slot_o   (status_slot),
      .status_o        (status),
      .late_event_o    (late_event),
      .mismatch_event_o(mismatch_event),
      .stale_event_o   (stale_event),
      .overflow_event_o(overflow_event)
  );

  // SCHEDULE, keyed by cycle
  partner_t partner_at[int];
  ours_t ours_at[int];
  int admit_at[int];
  lbf_desc_t admit_desc_at[int];
  int reg_at[int];  // {enable, K}
  int reset_at[int];  // cycles held in reset
  int next_period = 20;
  int next_slot = 0;
  int line_count = 0;
  int k_now = 0;

  function automatic sums_t random_sums();
    sums_t s;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      unique case ($urandom_range(7))
        0: s[b] = 24'h7F_FFF0 + 24'($urandom_range(15));
        1: s[b] = 24'h80_0000 + 24'($urandom_range(15));
        default: s[b] = 24'($urandom);
      endcase
    end
    return s;
  endfunction

  function automatic logic [CAS_TAG_W-1:0] tag_of(int line_index, int generation);
    return {4'(generation), 8'(line_index)};
  endfunction

  // One line of ours: fire, admission and n sums; sums from cut_cycle on are left out.
  function automatic int our_line(int fire, int line_index, int generation, int n,
                                  bit selftest = 0, int cut_cycle = -1);
    lbf_desc_t d;
    int slot;
    slot = next_slot;
    next_slot = (next_slot + 1) % NUM_SLOTS;
    d = '0;
    d.line_index = 8'(line_index);
    d.generation = 16'(generation);
    d.bank = selftest ? BANK_SELFTEST : lbf_bank_e'(generation % 2);
    d.entry.num_samples = 14'(n);
    d.entry.latency = 10'(LATENCY);
    d.fire_period = 32'(fire);
    admit_at[2*fire+ADMIT_DELAY] = slot;
    admit_desc_at[2*fire+ADMIT_DELAY] = d;
    for (int i = 0; i < n; i++) begin
      int c;
      ours_t o;
      c = 2 * (fire + LATENCY + i);
      if (cut_cycle >= 0 && c >= cut_cycle) break;
      o.tag = '{slot: SLOT_W'(slot), index: INDEX_W'(i), first: i == 0, last: i == n - 1};
      o.sum = random_sums();
      ours_at[c] = o;
    end
    line_count++;
    return slot;
  endfunction

  // A partner line from start_cycle on, one sample every two cycles. A sample at skip is
  // left out and the line stops before stop.
  function automatic void partner_line(int start_cycle, int count, logic [CAS_TAG_W-1:0] tag,
                                       int skip = -1, int stop = -1);
    for (int i = 0; i < count; i++) begin
      partner_t p;
      if (i == skip) continue;
      if (stop >= 0 && i >= stop) break;
      p.first = (i == 0);
      p.tag = tag;
      p.sum = random_sums();
      partner_at[start_cycle+2*i] = p;
    end
  endfunction

  // Cycle of partner sample 0 for a line fired at fire, d periods late, in the first (0) or
  // second (1) cycle of the period.
  function automatic int partner_start(int fire, int d, int phase = 1);
    return 2 * (fire + LATENCY + d) + phase;
  endfunction

  function automatic void set_reg(int k, bit enable);
    reg_at[2*next_period] = (int'(enable) << 8) | k;
    k_now = k;
    next_period += 4;
  endfunction

  // Lines of n samples with a partner d periods late, one after the other and idle between.
  function automatic void simple_line(int n, int d, int phase = 1, int skip = -1, int stop = -1,
                                      int partner_n = -1, int tag_line_offset = 0,
                                      int tag_generation_offset = 0);
    int fire;
    int line_index;
    int generation;
    void'(our_line(next_period, line_count % 200, 3, n));
    fire = next_period;
    line_index = (line_count - 1) % 200;
    generation = 3;
    partner_line(partner_start(fire, d, phase), partner_n < 0 ? n : partner_n,
                 tag_of(line_index + tag_line_offset, generation + tag_generation_offset), skip,
                 stop);
    next_period = fire + LATENCY + n + k_now + 40 + (d > 0 ? d : 0);
  endfunction

  initial begin
    int fire;
    int fire2;
    int slot;
    int trace;
    string path;
    int unsigned reseed;

    if ($value$plusargs("reseed=%d", reseed)) void'($urandom(reseed));
    if (!$value$plusargs("trace=%s", path)) path = "cascade_trace.txt";

    // on time and late at K = 4, partner in the second cycle like a chip
    set_reg(4, 1);
    for (int d = 0; d <= 6; d++) simple_line(96 + 8 * d, d);
    // partner in the first cycle of the period: K on time, K + 1 late
    simple_line(100, 4, 0);
    simple_line(100, 5, 0);

    // K = 32: skews 0 to 33, an early partner, and one that fills the FIFO
    set_reg(32, 1);
    simple_line(120, 0);
    simple_line(120, 16);
    simple_line(120, 32);
    simple_line(120, 33);
    simple_line(160, -20);
    simple_line(160, -31);
    simple_line(160, -32);
    simple_line(200, -40);

    // K = 0
    set_reg(0, 1);
    simple_line(100, 0);
    simple_line(100, 0, 0);
    simple_line(100, 1);

    // gaps, a stopped partner, mismatches and a longer partner line at K = 8
    set_reg(8, 1);
    simple_line(128, 2, 1, 50);
    simple_line(128, 2, 1, -1, 70);
    simple_line(128, 2, 1, 0);
    simple_line(128, 3, 1, -1, -1, -1, 0, 1);
    simple_line(128, 3, 1, -1, -1, -1, 5, 0);
    simple_line(128, 3, 1, -1, -1, 150);
    simple_line(128, 8, 1, -1, -1, 1);

    // older tag: the previous line's tag comes again before the right partner line
    fire = next_period;
    slot = our_line(fire, 40, 3, 100);
    partner_line(partner_start(fire, 1), 100, tag_of(40, 3));
    next_period = fire + LATENCY + 100 + 8 + 40;
    fire2 = next_period;
    slot = our_line(fire2, 41, 3, 100);
    partner_line(partner_start(fire2, -20), 10, tag_of(40, 3));
    partner_line(partner_start(fire2, 0), 100, tag_of(41, 3));
    next_period = fire2 + LATENCY + 100 + 8 + 40;

    // two lines in flight: the second is admitted while the first runs and its partner is
    // early, so both partner lines share the FIFO
    fire = next_period;
    slot = our_line(fire, 50, 4, 160);
    partner_line(partner_start(fire, 2), 160, tag_of(50, 4));
    fire2 = fire + 160 + 8 + 10;
    slot = our_line(fire2, 51, 4, 160);
    partner_line(partner_start(fire2, -10), 160, tag_of(51, 4));
    next_period = fire2 + LATENCY + 160 + 8 + 40;

    // a partner without a first sample, then a line without any partner
    partner_line(2 * next_period + 1, 30, tag_of(0, 0));
    for (int i = 0; i < 30; i++) partner_at[2*next_period+1+2*i].first = 0;
    next_period += 40;
    simple_line(100, 0, 1, -1, 0);

    // self-test line: no partner contribution, nothing flagged, not sent on cas_*_o
    fire = next_period;
    slot = our_line(fire, 60, 5, 100, 1);
    next_period = fire + LATENCY + 100 + 8 + 40;

    // disabled: the partner is ignored
    set_reg(8, 0);
    simple_line(100, 0);
    simple_line(100, 20);

    // reset in mid-line with the partner still sending, and a partner first sample in the
    // first cycle after reset
    set_reg(8, 1);
    fire = next_period;
    slot = our_line(fire, 70, 6, 128, 0, 2 * (fire + LATENCY + 40));
    partner_line(partner_start(fire, 1), 128, tag_of(70, 6));
    reset_at[2*(fire+LATENCY+40)+1] = 3;
    partner_at[2*(fire+LATENCY+40)+1+3] = '{first: 1, tag: tag_of(71, 6), sum: random_sums()};
    next_period = fire + LATENCY + 128 + 8 + 40;
    simple_line(100, 2);
    simple_line(100, 8);

    // random lines at random K
    for (int r = 0; r < 16; r++) begin
      int k;
      k = $urandom_range(32);
      set_reg(k, 1);
      simple_line(64 + 8 * $urandom_range(24), int'($urandom_range(k + 3)) - 2,
                  $urandom_range(1));
    end
    set_reg(0, 0);
    next_period += 100;

    // RUN
    trace = $fopen(path, "w");
    admit_valid = 1'b0;
    admit_slot = '0;
    cas_k = '0;
    cas_enable = 1'b0;
    bf_valid = 1'b0;
    bf_tag = '0;
    bf_sum = '0;
    cas_valid_i = 1'b0;
    cas_first_i = 1'b0;
    cas_tag_i = '0;
    cas_sum_i = '0;
    tb = '0;
    desc = '{default: '0};
    begin
      int reset_left;
      reset_left = 4;
      for (int c = 0; c < 2 * next_period; c++) begin
        @(negedge clk);

        // inputs of cycle c
        tb.tick = (c % 2 == 0);
        tb.period = 32'(c / 2);
        if (reset_at.exists(c)) reset_left = reset_at[c];
        rst_n = (reset_left == 0);
        if (reset_left > 0) reset_left--;
        if (reg_at.exists(c)) begin
          cas_k = CAS_K_W'(reg_at[c]);
          cas_enable = reg_at[c][8];
          $fwrite(trace, "REG %0d %0d %0d\n", c, cas_k, cas_enable);
        end
        admit_valid = admit_at.exists(c);
        if (admit_valid) begin
          lbf_desc_t d;
          d = admit_desc_at[c];
          admit_slot = SLOT_W'(admit_at[c]);
          desc[admit_at[c]] = d;
          $fwrite(trace, "ADM %0d %0d %0d %0d %0d %0d\n", c, admit_slot, d.line_index,
                  d.generation, d.entry.num_samples, d.bank == BANK_SELFTEST);
        end
        bf_valid = ours_at.exists(c);
        if (bf_valid) begin
          bf_tag = ours_at[c].tag;
          bf_sum = ours_at[c].sum;
          $fwrite(trace, "BF %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", c, bf_tag.slot,
                  bf_tag.index, bf_tag.first, bf_tag.last, bf_sum[0], bf_sum[1], bf_sum[2],
                  bf_sum[3]);
        end
        cas_valid_i = partner_at.exists(c);
        if (cas_valid_i) begin
          cas_first_i = partner_at[c].first;
          cas_tag_i = partner_at[c].tag;
          cas_sum_i = partner_at[c].sum;
          $fwrite(trace, "PIN %0d %0d %0d %0d %0d %0d %0d\n", c, cas_first_i, cas_tag_i,
                  cas_sum_i[0], cas_sum_i[1], cas_sum_i[2], cas_sum_i[3]);
        end else begin
          cas_first_i = 1'($urandom);
          cas_tag_i = 12'($urandom);
        end
        $fwrite(trace, "RST %0d %0d\n", c, rst_n);

        // outputs of cycle c
        #1;
        if (out_valid) begin
          $fwrite(trace, "OUT %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", c, out_tag.slot,
                  out_tag.index, out_tag.first, out_tag.last, out_sum[0], out_sum[1],
                  out_sum[2], out_sum[3]);
        end
        if (cas_valid_o) begin
          $fwrite(trace, "CAS %0d %0d %0d %0d %0d %0d %0d\n", c, cas_first_o, cas_tag_o,
                  cas_sum_o[0], cas_sum_o[1], cas_sum_o[2], cas_sum_o[3]);
        end
        if (!rst_n) begin
          $fwrite(trace, "CRS %0d %0d %0d %0d %0d %0d %0d %0d\n", c, cas_valid_o, cas_first_o,
                  cas_tag_o, cas_sum_o[0], cas_sum_o[1], cas_sum_o[2], cas_sum_o[3]);
        end
        if (status_valid) begin
          $fwrite(trace, "ST %0d %0d %0d %0d %0d\n", c, status_slot, status.late,
                  status.mismatch, status.overflow);
        end
        if (late_event || mismatch_event || stale_event || overflow_event) begin
          $fwrite(trace, "EV %0d %0d %0d %0d %0d\n", c, late_event, mismatch_event,
                  stale_event, overflow_event);
        end
      end
    end
    $fclose(trace);
    $display("lines: %0d, cycles: %0d", line_count, 2 * next_period);
    $display("TEST PASSED");
    $finish;
  end

endmodule
