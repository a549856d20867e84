// Unit testbench of the back end: lines back to back with changing decimation and banks.
module tb_ddc;
  import lbf_pkg::*;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n;
  lbf_timebase_t tb;
  logic tick_next;
  lbf_desc_t desc[NUM_SLOTS];
  lbf_bank_regs_t bank_regs[NUM_BANKS];
  logic [GAIN_W-1:0] gain[NUM_BANKS][GAIN_TABLE_LEN];
  logic rf_valid;
  lbf_tag_t rf_tag;
  logic [NUM_BEAMS-1:0][RF_W-1:0] rf_beam;
  logic iq_valid;
  lbf_tag_t iq_tag;
  lbf_iq_t [NUM_BEAMS-1:0] iq;
  logic iq_sat;

  always #7.8 clk = ~clk;

  lbf_ddc u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tb_i       (tb),
      .tick_next_i(tick_next),
      .desc_i     (desc),
      .bank_regs_i(bank_regs),
      .gain_i     (gain),
      .rf_valid_i (rf_valid),
      .rf_tag_i   (rf_tag),
      .rf_beam_i  (rf_beam),
      .iq_valid_o (iq_valid),
      .iq_tag_o   (iq_tag),
      .iq_o       (iq),
      .iq_sat_o   (iq_sat)
  );

  // TIME BASE
  assign tick_next = rst_n && !tb.tick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb.tick   <= 1'b0;
      tb.period <= '0;
    end else begin
      tb.tick <= !tb.tick;
      if (!tb.tick) tb.period <= tb.period + 1'b1;
    end
  end

  int trace;
  int unsigned line_number = 0;

  // Outputs are logged in the tick cycle, with the period they appear in.
  always @(negedge clk) begin
    if (rst_n && iq_valid) begin
      if (!tb.tick) $fatal(1, "iq_valid outside a tick cycle");
      $fwrite(trace, "O %0d %0d %0d %0d %0d %0d %h\n", tb.period, iq_tag.slot, iq_tag.index,
              iq_tag.first, iq_tag.last, iq_sat, iq);
    end
  end

  // CLEARED OUTPUT PORT
  // Reset clears the whole output port, and it stays clear until the first output after
  // the reset.
  logic port_cleared;

  always @(negedge clk) begin
    if (!rst_n) port_cleared = 1'b1;
    else if (iq_valid) port_cleared = 1'b0;
    if (port_cleared && $time > 10) begin
      if (iq_valid || iq_tag != '0 || iq != '0 || iq_sat) begin
        $fatal(1, "output port not clear after reset: valid %b tag %h sat %b", iq_valid, iq_tag,
               iq_sat);
      end
    end
  end

  // TASKS
  task automatic set_bank(input int bank, input int step, input int shift, input int flat,
                          input int level = 16'h1000);
    bank_regs[bank] = '0;
    bank_regs[bank].nco_step = 16'(step);
    bank_regs[bank].output_shift = 4'(shift);
    for (int k = 0; k < GAIN_TABLE_LEN; k++) begin
      gain[bank][k] = flat ? 16'(level) : 16'($urandom_range(16'h3000, 16'h0400));
    end
    $fwrite(trace, "B %0d %0d %0d", bank, step, shift);
    for (int k = 0; k < GAIN_TABLE_LEN; k++) $fwrite(trace, " %0d", gain[bank][k]);
    $fwrite(trace, "\n");
  endtask

  // One line of n samples, starting in the next tick cycle. Amplitude kind 0 is a mix of
  // tones, 1 is full-scale noise that saturates. Only the first sent samples are driven,
  // for a line that a reset cuts short.
  task automatic send_line(input int n, input int dec_code, input lbf_bank_e bank, input int kind,
                           input int sent = -1);
    int slot;
    slot = line_number % NUM_SLOTS;
    desc[slot] = '0;
    desc[slot].line_index = 8'(line_number);
    desc[slot].bank = bank;
    desc[slot].entry.num_samples = 14'(n);
    desc[slot].entry.decimation = lbf_dec_e'(dec_code);
    $fwrite(trace, "L %0d %0d %0d %0d %0d\n", line_number, slot, n, dec_code, bank);
    for (int k = 0; k < ((sent < 0) ? n : sent); k++) begin
      @(posedge clk);
      #1;
      if (!tb.tick) $fatal(1, "sample outside a tick cycle");
      rf_valid = 1'b1;
      rf_tag.slot = SLOT_W'(slot);
      rf_tag.index = INDEX_W'(k);
      rf_tag.first = (k == 0);
      rf_tag.last = (k == n - 1);
      $fwrite(trace, "S %0d", tb.period);
      for (int b = 0; b < NUM_BEAMS; b++) begin
        int value;
        if (kind == 0) begin
          value = int'(2000000.0 * $sin(0.05 * k * (b + 1)) + 1500000.0 * $cos(0.9 * k + b)) +
              $urandom_range(2000) - 1000;
        end else begin
          value = $urandom_range(32'h00ff_ffff);
          value = (value << 8) >>> 8;
        end
        rf_beam[b] = RF_W'(value);
        $fwrite(trace, " %0d", value);
      end
      $fwrite(trace, "\n");
      @(posedge clk);
      #1;
      rf_valid = 1'b0;
    end
    line_number++;
  endtask

  task automatic gap(input int periods);
    repeat (2 * periods) @(posedge clk);
  endtask

  // Reset in the tick cycle that follows, logged with the period it cuts. It is released
  // before a falling edge, so the next cycle is a tick cycle that can carry a sample.
  task automatic pulse_reset();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    $fwrite(trace, "R %0d\n", tb.period);
    repeat (3) @(negedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Banks and lines from a stimulus file: "B bank step shift gain[64]" sets a bank, and
  // "L count decimation bank gap" is followed by count rows of four beam samples.
  task automatic run_file(input string path);
    int file, bank, step, shift, count, dec_code, periods;
    string kind;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "B") begin
        if ($fscanf(file, "%d %d %d", bank, step, shift) != 3) $fatal(1, "bad bank line");
        // A bank is never written while a line that uses it is in flight.
        if (line_number != 0) gap(100);
        bank_regs[bank] = '0;
        bank_regs[bank].nco_step = 16'(step);
        bank_regs[bank].output_shift = 4'(shift);
        for (int k = 0; k < GAIN_TABLE_LEN; k++) begin
          int value;
          if ($fscanf(file, "%d", value) != 1) $fatal(1, "bad gain table");
          gain[bank][k] = 16'(value);
        end
        $fwrite(trace, "B %0d %0d %0d", bank, step, shift);
        for (int k = 0; k < GAIN_TABLE_LEN; k++) $fwrite(trace, " %0d", gain[bank][k]);
        $fwrite(trace, "\n");
      end else if (kind == "L") begin
        if ($fscanf(file, "%d %d %d %d", count, dec_code, bank, periods) != 4) begin
          $fatal(1, "bad line header");
        end
        gap(periods);
        send_file_line(file, count, dec_code, lbf_bank_e'(bank));
      end else begin
        $fatal(1, "unknown stimulus record %s", kind);
      end
    end
    $fclose(file);
  endtask

  task automatic send_file_line(input int file, input int n, input int dec_code,
                                input lbf_bank_e bank);
    int slot;
    slot = line_number % NUM_SLOTS;
    desc[slot] = '0;
    desc[slot].line_index = 8'(line_number);
    desc[slot].bank = bank;
    desc[slot].entry.num_samples = 14'(n);
    desc[slot].entry.decimation = lbf_dec_e'(dec_code);
    $fwrite(trace, "L %0d %0d %0d %0d %0d\n", line_number, slot, n, dec_code, bank);
    for (int k = 0; k < n; k++) begin
      @(posedge clk);
      #1;
      if (!tb.tick) $fatal(1, "sample outside a tick cycle");
      rf_valid = 1'b1;
      rf_tag.slot = SLOT_W'(slot);
      rf_tag.index = INDEX_W'(k);
      rf_tag.first = (k == 0);
      rf_tag.last = (k == n - 1);
      $fwrite(trace, "S %0d", tb.period);
      for (int b = 0; b < NUM_BEAMS; b++) begin
        int value;
        if ($fscanf(file, "%d", value) != 1) $fatal(1, "stimulus ends inside a line");
        rf_beam[b] = RF_W'(value);
        $fwrite(trace, " %0d", value);
      end
      $fwrite(trace, "\n");
      @(posedge clk);
      #1;
      rf_valid = 1'b0;
    end
    line_number++;
  endtask

  // SEQUENCE
  initial begin
    string path;
    int unsigned reseed;
    if (!$value$plusargs("trace=%s", path)) path = "ddc_trace.txt";
    if ($value$plusargs("reseed=%d", reseed)) void'($urandom(reseed));
    trace = $fopen(path, "w");
    rst_n = 1'b0;
    rf_valid = 1'b0;
    rf_tag = '0;
    rf_beam = '0;
    desc = '{default: '0};
    repeat (4) @(negedge clk);
    set_bank(0, 4321, 8, 0);
    set_bank(1, 60000, 6, 0);
    rst_n = 1'b1;

    // Samples are driven just after the clock edge that starts a tick cycle.
    @(posedge clk);
    #1;
    while (tb.tick) begin
      @(posedge clk);
      #1;
    end

    if ($value$plusargs("stimulus=%s", path)) begin
      run_file(path);
      gap(200);
      $fclose(trace);
      $display("TEST PASSED");
      $finish;
    end

    // decimation 8 then 2 with no gap, then a one-sample gap
    send_line(256, 3, BANK_0, 0);
    send_line(128, 1, BANK_0, 0);
    gap(1);
    send_line(384, 2, BANK_1, 0);
    send_line(128, 3, BANK_1, 0);
    gap(1);
    send_line(256, 1, BANK_SELFTEST, 0);
    gap(17);

    // flat gain, other steps and shifts, saturation
    set_bank(0, 0, 0, 1);
    send_line(128, 1, BANK_0, 0);
    set_bank(1, 16384, 12, 1);
    send_line(256, 2, BANK_1, 1);
    send_line(128, 3, BANK_0, 0);
    gap(100);
    set_bank(0, 333, 15, 0);
    send_line(8192 / 16, 3, BANK_0, 1);
    send_line(128, 2, BANK_1, 0);
    send_line(256, 1, BANK_0, 0);
    gap(100);

    // random lines on fixed banks, with gaps of zero to three periods
    set_bank(0, $urandom_range(65535), $urandom_range(10, 6), 0);
    set_bank(1, $urandom_range(65535), $urandom_range(10, 6), 0);
    for (int i = 0; i < 16; i++) begin
      send_line(128 * $urandom_range(4, 1), $urandom_range(3, 1), lbf_bank_e'($urandom_range(2)),
                $urandom_range(4) == 0);
      gap($urandom_range(3));
    end
    gap(100);

    // reset in mid-line with two lines in flight, the next line in the first cycle after it
    set_bank(0, 4321, 7, 0);
    send_line(256, 1, BANK_0, 0);
    send_line(512, 3, BANK_0, 0, 200);
    pulse_reset();
    send_line(256, 2, BANK_0, 0);
    send_line(128, 1, BANK_SELFTEST, 0);
    gap(100);

    // largest gain on full-scale noise, which takes the mixer outputs close to 2^27
    set_bank(1, 2345, 15, 1, 16'hffff);
    send_line(256, 3, BANK_1, 1);
    gap(100);

    $fclose(trace);
    $display("TEST PASSED");
    $finish;
  end

endmodule
