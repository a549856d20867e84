// Unit testbench of the delay generator: drives lines from a case file and dumps every output.
module tb_delaygen;
  import lbf_pkg::*;

  parameter int unsigned NUM_CHANNELS = 16;

  localparam int unsigned MAX_LINES = 32;
  localparam int unsigned ADMIT_CYCLES = 8;  // fire to admit pulse, as in the line sequencer
  localparam int unsigned RELEASE_PERIODS = 600;  // last sample to slot release

  // CLOCK, RESET AND TIME BASE
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dut_rst_n = 1'b0;
  int reset_at = -1;  // period of a reset in mid-traffic, none if negative
  lbf_timebase_t tb;
  logic tick_next;

  always #1 clk = !clk;

  // The tick leaves reset low, as the ingest's does, and tick_next is its D input.
  assign tick_next = !tb.tick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb.tick   <= 1'b0;
      tb.period <= '0;
    end else begin
      tb.tick <= !tb.tick;
      if (!tb.tick) tb.period <= tb.period + 1'b1;
    end
  end

  // DUT
  logic [NUM_SLOTS-1:0] slot_valid;
  lbf_desc_t desc[NUM_SLOTS];
  logic admit_valid;
  logic [SLOT_W-1:0] admit_slot;
  lbf_point_t elem[NUM_BANKS][NUM_CHANNELS];
  lbf_bank_regs_t bank_regs[NUM_BANKS];
  logic dg_fill;
  logic dg_valid;
  lbf_tag_t dg_tag;
  logic [BASE_W-1:0] dg_base[NUM_CHANNELS];
  lbf_tap_sel_t dg_tap[NUM_CHANNELS][NUM_BEAMS];
  logic dg_trk_fault;

  lbf_delaygen #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (dut_rst_n),
      .tb_i          (tb),
      .tick_next_i   (tick_next),
      .slot_valid_i  (slot_valid),
      .desc_i        (desc),
      .admit_valid_i (admit_valid),
      .admit_slot_i  (admit_slot),
      .elem_i        (elem),
      .bank_regs_i   (bank_regs),
      .dg_fill_o     (dg_fill),
      .dg_valid_o    (dg_valid),
      .dg_tag_o      (dg_tag),
      .dg_base_o     (dg_base),
      .dg_tap_o      (dg_tap),
      .dg_trk_fault_o(dg_trk_fault)
  );

  // CASE FILE
  int num_lines;
  int line_fire[MAX_LINES];
  int line_slot[MAX_LINES];
  int line_bank[MAX_LINES];
  int line_latency[MAX_LINES];
  int line_samples[MAX_LINES];
  int line_t0[MAX_LINES];
  int line_depth[MAX_LINES];
  lbf_beam_geom_t [NUM_BEAMS-1:0] line_beam[MAX_LINES];
  lbf_point_t line_elem[MAX_LINES][NUM_CHANNELS];

  task automatic read_case(input string path);
    int fd;
    int ox, oz, s, k, ex, ez;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d %d", num_lines, reset_at));
    if (num_lines > MAX_LINES) $fatal(1, "too many lines");
    for (int l = 0; l < num_lines; l++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d",
          line_fire[l],
          line_slot[l],
          line_bank[l],
          line_latency[l],
          line_samples[l],
          line_t0[l],
          line_depth[l]
      ));
      for (int b = 0; b < NUM_BEAMS; b++) begin
        void'($fscanf(fd, "%d %d %d %d", ox, oz, s, k));
        line_beam[l][b].origin.x  = POS_W'(ox);
        line_beam[l][b].origin.z  = POS_W'(oz);
        line_beam[l][b].sin_theta = DIR_W'(s);
        line_beam[l][b].cos_theta = DIR_W'(k);
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        void'($fscanf(fd, "%d %d", ex, ez));
        line_elem[l][c].x = POS_W'(ex);
        line_elem[l][c].z = POS_W'(ez);
      end
    end
    $fclose(fd);
  endtask

  // LINE DRIVER
  int release_period[NUM_SLOTS];

  task automatic wait_period(input int period);
    do @(posedge clk); while (!(tb.tick && tb.period == PERIOD_W'(period)));
  endtask

  task automatic admit_now(input int l);
    int slot;
    slot = line_slot[l];
    if (slot_valid[slot]) $fatal(1, "slot %0d still busy for line %0d", slot, l);
    for (int c = 0; c < NUM_CHANNELS; c++) elem[line_bank[l]][c] <= line_elem[l][c];
    bank_regs[line_bank[l]] <= '{start_depth: DEPTH_W'(line_depth[l]), default: '0};
    desc[slot] <= '{
        fire_period: PERIOD_W'(line_fire[l]),
        num_blocks: '0,
        entry: '{
            beam: line_beam[l],
            latency: LATENCY_W'(line_latency[l]),
            t0: T0_W'(line_t0[l]),
            discard: '0,
            partitions_m1: '0,
            decimation: DEC_2,
            num_samples: NSAMP_W'(line_samples[l])
        },
        bank: lbf_bank_e'(line_bank[l]),
        generation: '0,
        line_index: LINE_INDEX_W'(l)
    };
    slot_valid[slot] <= 1'b1;
    admit_valid <= 1'b1;
    admit_slot <= SLOT_W'(slot);
    release_period[slot] = line_fire[l] + line_latency[l] - FE_LEAD + line_samples[l] +
        RELEASE_PERIODS;
    @(posedge clk);
    admit_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && tb.tick) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_valid[s] && tb.period == PERIOD_W'(release_period[s])) slot_valid[s] <= 1'b0;
      end
    end
  end

  // MONITOR
  int dump_fd = 0;
  int records = 0;
  logic [BASE_W-1:0] held_base[NUM_CHANNELS];
  lbf_tap_sel_t held_tap[NUM_CHANNELS][NUM_BEAMS];
  lbf_tag_t held_tag;

  always @(posedge clk) begin
    if (rst_n && dump_fd != 0) begin
      if (!tb.tick && (dg_valid || dg_fill)) $fatal(1, "output strobe outside the tick cycle");
      if (tb.tick && (dg_valid || dg_fill)) begin
        $fwrite(dump_fd, "%1h%1h%04h%1h%08h", {dg_valid, dg_fill}, {2'b0, dg_tag.slot},
                16'(dg_tag.index), {1'b0, dg_trk_fault, dg_tag.last, dg_tag.first}, tb.period);
        for (int c = 0; c < NUM_CHANNELS; c++) $fwrite(dump_fd, "%08h", dg_base[c]);
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          for (int b = 0; b < NUM_BEAMS; b++) $fwrite(dump_fd, "%02h", dg_tap[c][b]);
        end
        $fwrite(dump_fd, "\n");
        records++;
      end
      if (tb.tick) begin
        held_base <= dg_base;
        held_tap  <= dg_tap;
        held_tag  <= dg_tag;
      end
      if (!tb.tick && dut_rst_n && (held_base != dg_base || held_tap != dg_tap ||
                                    held_tag != dg_tag)) begin
        if (records != 0 && (reset_at < 0 || tb.period < PERIOD_W'(reset_at) ||
                             tb.period > PERIOD_W'(reset_at + 2)))
          $fatal(1, "outputs changed in the second cycle of a period");
      end
    end
  end

  // TRACKER STEP RESULTS
  // A tracker writes its state only in the cycle after a step. The check looks inside path 0,
  // because a stray write right after reset is overwritten by the next line's start state.
  logic stepped_q = 1'b0;

  always @(posedge clk) begin
    if (dut_rst_n && u_dut.gen_path[0].u_tracker.s1_valid_q != stepped_q)
      $fatal(1, "tracker result and step disagree at period %0d", tb.period);
    stepped_q <= dut_rst_n && u_dut.step;
  end

  // RESET STATE
  // From reset to the first fill after it the outputs keep their reset values.
  localparam lbf_tap_sel_t TAP_MUTED = '{mute: 1'b1, offset: '0, phase: '0};
  logic after_reset = 1'b0;

  function automatic bit at_reset_values();
    if (dg_fill || dg_valid || dg_trk_fault || dg_tag != '0) return 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (dg_base[c] != '0) return 0;
      for (int b = 0; b < NUM_BEAMS; b++) if (dg_tap[c][b] != TAP_MUTED) return 0;
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (!dut_rst_n) after_reset <= 1'b1;
    else if (dg_fill || dg_valid) after_reset <= 1'b0;
    if ((!dut_rst_n || after_reset) && !dg_fill && !dg_valid && !at_reset_values())
      $fatal(1, "outputs left their reset values before a fill at period %0d", tb.period);
  end

  // INITIALIZER RUNS
  // The initializer is idle out of reset. Each line start writes every tracker datapath
  // once, in order, and keeps the initializer busy for at most 2 NUM_CHANNELS + 18 cycles.
  localparam int INIT_CYCLES = 2 * NUM_CHANNELS + 18;
  int init_age = -1;  // cycles after the start cycle, negative if none since reset
  int init_writes = 0;

  always @(posedge clk) begin
    if (!dut_rst_n) begin
      init_age <= -1;
      init_writes <= 0;
    end else begin
      if ((u_dut.init_busy || u_dut.init_write) && (init_age < 0 || init_age >= INIT_CYCLES))
        $fatal(1, "initializer busy or writing outside a line start at period %0d", tb.period);
      if (u_dut.init_write) begin
        if (int'(u_dut.init_index) != init_writes)
          $fatal(1, "initializer wrote tracker %0d, expected %0d", u_dut.init_index, init_writes);
        init_writes <= init_writes + 1;
      end
      if (init_age == INIT_CYCLES && init_writes != 2 * NUM_CHANNELS)
        $fatal(1, "initializer wrote %0d trackers, expected %0d", init_writes, 2 * NUM_CHANNELS);
      if (u_dut.init_start_q) begin
        init_age <= 0;
        init_writes <= 0;
      end else if (init_age >= 0) begin
        init_age <= init_age + 1;
      end
    end
  end

  // SEQUENCE
  initial begin
    string case_path;
    string dump_path;
    int last_period;
    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "+case= missing");
    if (!$value$plusargs("dump=%s", dump_path)) $fatal(1, "+dump= missing");
    read_case(case_path);

    slot_valid = '0;
    admit_valid = 1'b0;
    admit_slot = '0;
    desc = '{default: '0};
    elem = '{default: '0};
    bank_regs = '{default: '0};
    release_period = '{default: -1};
    dump_fd = $fopen(dump_path, "w");
    if (dump_fd == 0) $fatal(1, "cannot open %s", dump_path);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    dut_rst_n <= 1'b1;

    fork
      begin
        for (int l = 0; l < num_lines; l++) begin
          wait_period(line_fire[l]);
          if (line_fire[l] == reset_at) begin
            // Admit in the first cycle after the reset ends
            wait (!dut_rst_n);
            wait (dut_rst_n);
            admit_now(l);
          end else begin
            repeat (ADMIT_CYCLES) @(posedge clk);
            admit_now(l);
          end
        end
      end
      begin
        if (reset_at >= 0) begin
          wait_period(reset_at);
          dut_rst_n <= 1'b0;
          repeat (4) @(posedge clk);
          // In the product the tick is reset with the unit, so the unit leaves reset into
          // a second cycle. End the reset at an edge that starts one.
          while (!tb.tick) @(posedge clk);
          dut_rst_n <= 1'b1;
        end
      end
    join
    last_period = line_fire[num_lines-1] + line_latency[num_lines-1] - FE_LEAD +
        line_samples[num_lines-1] + 16;
    wait_period(last_period);
    $fclose(dump_fd);
    dump_fd = 0;
    $display("%0d output periods recorded", records);
    $display("TEST PASSED");
    $finish;
  end

endmodule
