// Unit testbench of the aperture unit over random geometry, f-numbers, tables and dead masks.
module tb_apod
  import lbf_pkg::*;
#(
    parameter int unsigned NC = 16
);
  localparam int unsigned NUM_LINES = 11;
  localparam int unsigned EXACT_LINE = 10;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n;
  lbf_timebase_t tb;
  logic [NUM_SLOTS-1:0] slot_valid;
  lbf_desc_t desc[NUM_SLOTS];
  logic [NC-1:0] dead_mask[NUM_SLOTS];
  logic admit_valid;
  logic [SLOT_W-1:0] admit_slot;
  lbf_point_t elem[NUM_BANKS][NC];
  logic [APOD_W-1:0] apod[NUM_BANKS][APOD_TABLE_LEN];
  lbf_bank_regs_t bank_regs[NUM_BANKS];
  logic ap_valid;
  lbf_tag_t ap_tag;
  logic [APOD_W-1:0] ap_weight[NC][NUM_BEAMS];
  logic [NUM_BEAMS-1:0] ap_active[NC];

  always #7.8 clk = ~clk;

  // D input of the tick, which leaves reset low
  logic tick_next;
  assign tick_next = !tb.tick;

  lbf_apod #(
      .NUM_CHANNELS(NC)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tb_i         (tb),
      .tick_next_i  (tick_next),
      .slot_valid_i (slot_valid),
      .desc_i       (desc),
      .dead_mask_i  (dead_mask),
      .admit_valid_i(admit_valid),
      .admit_slot_i (admit_slot),
      .elem_i       (elem),
      .apod_i       (apod),
      .bank_regs_i  (bank_regs),
      .ap_valid_o   (ap_valid),
      .ap_tag_o     (ap_tag),
      .ap_weight_o  (ap_weight),
      .ap_active_o  (ap_active)
  );

  // TIME BASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb <= '0;
    end else begin
      tb.tick <= !tb.tick;
      if (!tb.tick) tb.period <= tb.period + 1'b1;
    end
  end

  // TRACE
  // Signed fields are written as unsigned codes and sign-extended by the checker. The tag
  // is taken in the tick cycle, the flags and weights in the second cycle of the period.
  int trace;
  string trace_name;
  bit sample_due = 1'b0;
  logic [PERIOD_W-1:0] sample_period;
  lbf_tag_t sample_tag;

  always @(negedge clk) begin
    if (!rst_n) begin
      sample_due = 1'b0;
    end else if (ap_valid) begin
      if (!tb.tick) $fatal(1, "ap_valid_o outside the tick cycle");
      sample_due = 1'b1;
      sample_period = tb.period;
      sample_tag = ap_tag;
    end else if (sample_due) begin
      sample_due = 1'b0;
      $fwrite(trace, "AP %0d %0d %0d %0d %0d\n", sample_period, sample_tag.slot, sample_tag.index,
              sample_tag.first, sample_tag.last);
      for (int c = 0; c < NC; c++) begin
        $fwrite(trace, "A %0d", c);
        for (int b = 0; b < NUM_BEAMS; b++)
        $fwrite(trace, " %0d %0d", ap_weight[c][b], ap_active[c][b]);
        $fwrite(trace, "\n");
      end
    end
  end

  // CONFIGURATION
  // Beam directions are unit vectors at random angles up to 45 degrees, rounded to s1.30.
  function automatic lbf_beam_geom_t random_beam();
    lbf_beam_geom_t beam;
    real angle;
    angle = (real'($urandom_range(0, 2000)) - 1000.0) / 1000.0 * 0.7854;
    beam.origin.x = POS_W'(int'($urandom_range(0, 1200)) - 600);
    beam.origin.z = POS_W'(int'($urandom_range(0, 64)) - 32);
    beam.sin_theta = DIR_W'(longint'($floor($sin(angle) * 1073741824.0 + 0.5)));
    beam.cos_theta = DIR_W'(longint'($floor($cos(angle) * 1073741824.0 + 0.5)));
    return beam;
  endfunction

  task automatic setup_banks();
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int c = 0; c < NC; c++) begin
        elem[k][c].x = POS_W'((int'(c) * 2 - int'(NC) + 1) * 48 + int'($urandom_range(0, 6)) - 3);
        elem[k][c].z = POS_W'(k == 1 ? int'($urandom_range(0, 40)) : 0);
      end
      for (int i = 0; i < APOD_TABLE_LEN; i++) apod[k][i] = APOD_W'($urandom);
      bank_regs[k] = '0;
    end
    trace_banks();
  endtask

  task automatic trace_banks();
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int c = 0; c < NC; c++)
      $fwrite(trace, "E %0d %0d %0d %0d\n", k, c, elem[k][c].x, elem[k][c].z);
      for (int i = 0; i < APOD_TABLE_LEN; i++) $fwrite(trace, "K %0d %0d %0d\n", k, i, apod[k][i]);
    end
  endtask

  // EXACT INDEX STEPS
  // At start depth 32 and slope 8192, an axial beam at distance Dx (1/16 sample) from
  // element c has 64 H / A = 16 Dx, and the index of sample n reaches j exactly where
  // 16 Dx = j (32 + n). Each beam puts one channel at such a distance, with n on a refresh
  // sample of that channel-beam, so the step that lands exactly on its bound is weighed.
  localparam int EXACT_DX[NUM_BEAMS] = '{108, 85, 99, 105};  // n = 4, 2, 1, 3

  task automatic exact_beams(input int unsigned bank, inout lbf_desc_t d);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      d.entry.beam[b].origin.x  = POS_W'(int'(elem[bank][b].x) - EXACT_DX[b]);
      d.entry.beam[b].origin.z  = '0;
      d.entry.beam[b].sin_theta = '0;
      d.entry.beam[b].cos_theta = DIR_W'(1 << 30);
    end
  endtask

  // LINES
  int unsigned line_count = 0;
  int unsigned sample_count = 0;
  logic [PERIOD_W-1:0] free_period = '0;  // first period the next line's sample 0 may use
  logic [PERIOD_W-1:0] last_fire = -PRI_MIN;
  int unsigned last_samples = 0;

  task automatic fire_line(input int unsigned line);
    lbf_desc_t d;
    int unsigned slot;
    int unsigned bank;
    int unsigned depth;
    int unsigned slope;
    logic [PERIOD_W-1:0] fire;
    slot  = line % NUM_SLOTS;
    bank  = (line % 5 == 4) ? 2 : line % 2;
    depth = (line % 3 == 0) ? 32 : $urandom_range(32, 400);
    case (line % 4)
      0: slope = 16384;
      1: slope = 8192;
      2: slope = $urandom_range(1000, 20000);
      default: slope = $urandom_range(0, 65535);
    endcase
    if (line == 3) slope = 0;
    if (line == EXACT_LINE) begin
      depth = 32;
      slope = 8192;
    end
    d = '0;
    d.line_index = LINE_INDEX_W'(line);
    d.bank = lbf_bank_e'(bank);
    // Long lines leave the gap rule binding instead of PRI_MIN, so the initializer starts
    // right after the previous line's last sample.
    d.entry.num_samples =
        NSAMP_W'((line % 3 == 2) ? $urandom_range(1100, 1400) : $urandom_range(128, 400));
    d.entry.latency = LATENCY_W'($urandom_range(L_MIN, L_MAX));
    for (int b = 0; b < NUM_BEAMS; b++) d.entry.beam[b] = random_beam();
    if (line == EXACT_LINE) exact_beams(bank, d);

    // fire as soon as the gap rule allows
    fire = free_period + PERIOD_W'(FRONT_GAP) - PERIOD_W'(d.entry.latency) + PERIOD_W'(FE_LEAD);
    if ($signed(fire - last_fire) < PRI_MIN) fire = last_fire + PRI_MIN;
    if ($signed(fire - tb.period) < 2) fire = tb.period + 2;
    last_fire = fire;
    d.fire_period = fire;
    while (tb.period != fire) @(posedge clk);
    repeat (16) @(posedge clk);

    if (bank < 2) begin
      bank_regs[bank].start_depth = DEPTH_W'(depth);
      bank_regs[bank].aperture_slope = 16'(slope);
    end
    desc[slot] = d;
    dead_mask[slot] = NC'($urandom) & NC'($urandom);
    if (line == EXACT_LINE) dead_mask[slot] = '0;
    slot_valid[slot] = 1'b1;
    admit_slot  <= SLOT_W'(slot);
    admit_valid <= 1'b1;
    @(posedge clk);
    admit_valid <= 1'b0;
    $fwrite(trace, "LINE %0d %0d %0d %0d %0d %0d %0d\n", slot, bank, depth, slope,
            d.fire_period + d.entry.latency - FE_LEAD, d.entry.num_samples, dead_mask[slot]);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      int ox;
      int oz;
      int sine;
      int cosine;
      ox = int'(unsigned'(d.entry.beam[b].origin.x));
      oz = int'(unsigned'(d.entry.beam[b].origin.z));
      sine = int'(d.entry.beam[b].sin_theta);
      cosine = int'(d.entry.beam[b].cos_theta);
      $fwrite(trace, "B %0d %0d %0d %0d %0d\n", b, ox, oz, sine, cosine);
    end
    free_period  = d.fire_period + d.entry.latency - FE_LEAD + d.entry.num_samples;
    last_samples = d.entry.num_samples;
    sample_count += d.entry.num_samples;
    line_count++;
  endtask

  function automatic bit fire_too_early();
    return $signed(free_period - tb.period) > 300 || $signed(last_fire + PRI_MIN - tb.period) > 300;
  endfunction

  // A reset halfway through a line: that line and any line waiting behind it are lost, and
  // the time base starts again from period 0.
  int reset_line = -1;

  task automatic reset_in_line();
    while ($signed(free_period - tb.period) > int'(last_samples / 2)) @(posedge clk);
    // Start the reset at the end of a period, so that its sample is whole in the trace.
    while (tb.tick) @(posedge clk);
    $fwrite(trace, "RESET %0d\n", tb.period);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) slot_valid[s] = 1'b0;
    free_period = '0;
    last_fire   = -PRI_MIN;
    sample_count -= last_samples / 2;
  endtask

  // INITIALIZER WRITES
  // Every start of the initializer owes one write per pair and no write comes without one.
  // A stray write would not reach the ports, because the next start rewrites every pair.
  int writes_owed = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_owed = 0;
    end else begin
      if (u_dut.init_write) begin
        if (writes_owed == 0)
          $fatal(1, "initializer write without a start at period %0d", tb.period);
        writes_owed--;
      end
      if (u_dut.u_init.start_i) writes_owed += 2 * NC;
    end
  end

  initial begin
    #5ms;
    $fatal(1, "time-out");
  end

  initial begin
    if (!$value$plusargs("trace=%s", trace_name)) trace_name = "apod_trace.txt";
    void'($value$plusargs("reset_line=%d", reset_line));
    trace = $fopen(trace_name, "w");
    rst_n = 1'b0;
    slot_valid = '0;
    admit_valid = 1'b0;
    admit_slot = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      desc[s] = '0;
      dead_mask[s] = '0;
    end
    setup_banks();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);

    for (int line = 0; line < NUM_LINES; line++) begin
      while (fire_too_early()) @(posedge clk);
      fire_line(line);
      if (line == reset_line) reset_in_line();
    end
    while (tb.period < free_period + 4) @(posedge clk);

    $fclose(trace);
    $display("TEST PASSED (%0d lines, %0d samples)", line_count, sample_count);
    $finish;
  end

endmodule
