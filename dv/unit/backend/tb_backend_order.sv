// Back-end chain testbench for line order at tight line boundaries.
module tb_backend_order;
  import lbf_pkg::*;

  localparam int unsigned MAX_LINES = 16;
  localparam int unsigned GENERATION = 100;
  localparam int unsigned OUTPUT_OFFSET = 537;  // fire to I/Q output 0, plus L_MAX and D
  localparam int unsigned MAX_ERRORS = 10;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n;
  lbf_timebase_t tb;
  logic [NUM_SLOTS-1:0] slot_valid;
  lbf_desc_t desc[NUM_SLOTS];
  lbf_line_status_t status[NUM_SLOTS];
  lbf_bank_regs_t bank_regs[NUM_BANKS];
  logic [GAIN_W-1:0] gain[NUM_BANKS][GAIN_TABLE_LEN];
  logic bf_valid;
  lbf_tag_t bf_tag;
  logic [NUM_BEAMS-1:0][SUM_W-1:0] bf_sum;

  logic coef_req_valid;
  logic coef_req_bank;
  logic [BIN_W-1:0] coef_req_bin;
  lbf_coef_set_t coef;
  logic iq_valid;
  lbf_tag_t iq_tag;
  logic line_done_valid;
  logic [SLOT_W-1:0] line_done_slot;
  logic overrun_drop;
  logic idle;
  logic [AXIS_W-1:0] tdata;
  logic tvalid, tready, tlast, tuser;

  always #7.8 clk = ~clk;

  // CHAIN
  tb_backend_chain u_chain (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .tb_i             (tb),
      .slot_valid_i     (slot_valid),
      .desc_i           (desc),
      .status_i         (status),
      .bank_regs_i      (bank_regs),
      .gain_i           (gain),
      .bf_valid_i       (bf_valid),
      .bf_tag_i         (bf_tag),
      .bf_sum_i         (bf_sum),
      .coef_i           (coef),
      .coef_req_valid_o (coef_req_valid),
      .coef_req_bank_o  (coef_req_bank),
      .coef_req_bin_o   (coef_req_bin),
      .iq_valid_o       (iq_valid),
      .iq_tag_o         (iq_tag),
      .line_done_valid_o(line_done_valid),
      .line_done_slot_o (line_done_slot),
      .overrun_drop_o   (overrun_drop),
      .idle_o           (idle),
      .tdata_o          (tdata),
      .tvalid_o         (tvalid),
      .tready_i         (tready),
      .tlast_o          (tlast),
      .tuser_o          (tuser)
  );

  // TIME BASE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb.tick   <= 1'b0;
      tb.period <= '0;
    end else begin
      tb.tick <= !tb.tick;
      if (!tb.tick) tb.period <= tb.period + 1'b1;
    end
  end

  // COEFFICIENT MEMORY MODEL
  // Two register stages give the data exactly COEF_LAT cycles after the request.
  lbf_coef_t bank_image[NUM_BANKS][MAX_PARTITIONS][FFT_LEN];
  logic req_valid_q;
  logic req_bank_q;
  logic [BIN_W-1:0] req_bin_q;

  always @(posedge clk) begin
    req_valid_q <= coef_req_valid;
    req_bank_q  <= coef_req_bank;
    req_bin_q   <= coef_req_bin;
    if (req_valid_q) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int p = 0; p < MAX_PARTITIONS; p++) begin
          coef[lane][p] <= bank_image[req_bank_q][p][lane*BLOCK_LEN+int'(req_bin_q)];
        end
      end
    end
  end

  // LINE PLAN
  typedef struct {
    int slot;
    int n;
    int dec;
    int discard;
    int partitions;
    int latency;
    int bank;
    int fire;
  } line_t;

  line_t lines[MAX_LINES];
  int num_lines;
  int trace;
  int errors = 0;

  function automatic int num_blocks(int n, int discard);
    return (n + discard - 1) / 128 + 1;
  endfunction

  function automatic int num_outputs(int k);
    return lines[k].n >> lines[k].dec;
  endfunction

  task automatic report(string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("%0t period %0d: %s", $time, tb.period, text);
  endtask

  task automatic read_case();
    string path;
    int file, k, number, value, step, shift;
    int partition, bin, re, im;

    if (!$value$plusargs("case=%s", path)) path = "lines.txt";
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "missing %s", path);
    num_lines = 0;
    while (!$feof(
        file
    ) && $fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d\n",
        k,
        lines[num_lines].slot,
        lines[num_lines].n,
        lines[num_lines].dec,
        lines[num_lines].discard,
        lines[num_lines].partitions,
        lines[num_lines].latency,
        lines[num_lines].bank,
        lines[num_lines].fire
    ) == 9) begin
      if (k != num_lines || k >= MAX_LINES) $fatal(1, "line %0d out of order in %s", k, path);
      num_lines++;
    end
    $fclose(file);

    if (!$value$plusargs("bank=%s", path)) path = "bank.txt";
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "missing %s", path);
    while ($fscanf(
        file, "%d %d %d", number, step, shift
    ) == 3) begin
      bank_regs[number].nco_step = 16'(step);
      bank_regs[number].output_shift = 4'(shift);
      for (int i = 0; i < GAIN_TABLE_LEN; i++) begin
        if ($fscanf(file, "%d", value) != 1) $fatal(1, "short gain table in %s", path);
        gain[number][i] = GAIN_W'(value);
      end
    end
    $fclose(file);

    if (!$value$plusargs("coef=%s", path)) path = "coef.txt";
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "missing %s", path);
    while ($fscanf(
        file, "%d %d %d %d %d\n", number, partition, bin, re, im
    ) == 5) begin
      bank_image[number][partition][bin].re = COEF_W'(re);
      bank_image[number][partition][bin].im = COEF_W'(im);
    end
    $fclose(file);
  endtask

  // STIMULUS
  initial begin
    string path;
    rst_n = 1'b0;
    slot_valid = '0;
    desc = '{default: '0};
    status = '{default: '0};
    bank_regs = '{default: '0};
    gain = '{default: '{default: '0}};
    bank_image = '{default: '{default: '{default: '0}}};
    bf_valid = 1'b0;
    bf_tag = '0;
    bf_sum = '0;
    tready = 1'b0;
    read_case();
    if (!$value$plusargs("trace=%s", path)) path = "order_trace.txt";
    trace = $fopen(path, "w");
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  // Admission, beam sums and the sink change just after the clock edge.
  always @(posedge clk) begin
    #1;
    bf_valid = 1'b0;
    tready   = ($urandom_range(99) >= 40);
    if (rst_n && tb.tick) begin
      for (int k = 0; k < num_lines; k++) begin
        int offset;
        if (tb.period == lines[k].fire) begin
          if (slot_valid[lines[k].slot]) $fatal(1, "line %0d fired on a busy slot", k);
          desc[lines[k].slot] = '0;
          desc[lines[k].slot].line_index = LINE_INDEX_W'(k);
          desc[lines[k].slot].generation = GEN_W'(GENERATION + k);
          desc[lines[k].slot].bank = lbf_bank_e'(lines[k].bank);
          desc[lines[k].slot].fire_period = PERIOD_W'(lines[k].fire);
          desc[lines[k].slot].num_blocks = BLOCK_INDEX_W'(num_blocks(lines[k].n, lines[k].discard));
          desc[lines[k].slot].entry.num_samples = NSAMP_W'(lines[k].n);
          desc[lines[k].slot].entry.decimation = lbf_dec_e'(lines[k].dec);
          desc[lines[k].slot].entry.partitions_m1 = 2'(lines[k].partitions - 1);
          desc[lines[k].slot].entry.discard = DISCARD_W'(lines[k].discard);
          desc[lines[k].slot].entry.latency = LATENCY_W'(lines[k].latency);
          slot_valid[lines[k].slot] = 1'b1;
        end
        offset = int'(tb.period) - lines[k].fire - lines[k].latency;
        if (offset >= 0 && offset < lines[k].n) begin
          bf_valid = 1'b1;
          bf_tag.slot = SLOT_W'(lines[k].slot);
          bf_tag.index = INDEX_W'(offset);
          bf_tag.first = (offset == 0);
          bf_tag.last = (offset == lines[k].n - 1);
          $fwrite(trace, "S %0d", k);
          for (int b = 0; b < NUM_BEAMS; b++) begin
            int value;
            value = $urandom_range(1 << 21) - (1 << 20);
            bf_sum[b] = SUM_W'(value);
            $fwrite(trace, " %0d", value);
          end
          $fwrite(trace, "\n");
        end
      end
    end
  end

  // PACKER INPUT ORDER
  // Samples must come line by line in fire order, each line whole and at its fixed period.
  int iq_line = 0;
  int iq_next = 0;

  always @(posedge clk) begin
    if (rst_n && iq_valid) begin
      int   want_period;
      logic final_sample;
      $fwrite(trace, "I %0d %0d %0d %0d %0d\n", tb.period, iq_tag.slot, iq_tag.index, iq_tag.first,
              iq_tag.last);
      if (iq_line >= num_lines) begin
        report($sformatf(
               "I/Q sample slot %0d index %0d after the last line", iq_tag.slot, iq_tag.index));
      end else begin
        want_period = lines[iq_line].fire + L_MAX + OUTPUT_OFFSET + lines[iq_line].discard +
            (iq_next << lines[iq_line].dec);
        if (int'(iq_tag.slot) != lines[iq_line].slot || int'(iq_tag.index) != iq_next) begin
          report($sformatf(
                 "I/Q sample slot %0d index %0d while line %0d (slot %0d) waits for index %0d",
                 iq_tag.slot,
                 iq_tag.index,
                 iq_line,
                 lines[iq_line].slot,
                 iq_next
                 ));
        end
        final_sample = (iq_next == num_outputs(iq_line) - 1);
        if (iq_tag.first != (iq_next == 0) || iq_tag.last != final_sample) begin
          report(
              $sformatf(
              "line %0d index %0d: first %0d last %0d", iq_line, iq_next, iq_tag.first, iq_tag.last
              ));
        end
        if (int'(tb.period) != want_period) begin
          report($sformatf(
                 "line %0d index %0d in period %0d, expected %0d",
                 iq_line,
                 iq_next,
                 tb.period,
                 want_period
                 ));
        end
        if (final_sample) begin
          iq_line++;
          iq_next = 0;
        end else begin
          iq_next++;
        end
      end
    end
  end

  // BUS ORDER
  // Every packet must be whole and closed by its trailer before the next line's header.
  int bus_line = 0;
  int bus_beat = 0;

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      int last_beat;
      $fwrite(trace, "A %0d %0d %h\n", tuser, tlast, tdata);
      if (bus_line >= num_lines) begin
        report($sformatf("beat %h after the last packet", tdata));
      end else begin
        last_beat = 2 * num_outputs(bus_line) + HEADER_BEATS;
        if (tuser != (bus_beat == 0)) begin
          report($sformatf("line %0d beat %0d: TUSER %0d", bus_line, bus_beat, tuser));
        end
        if (bus_beat == 0 && int'(tdata[LINE_INDEX_W-1:0]) != bus_line) begin
          report($sformatf(
                 "header of line %0d while line %0d is due", tdata[LINE_INDEX_W-1:0], bus_line));
        end
        if (tlast != (bus_beat == last_beat)) begin
          report($sformatf(
                 "line %0d beat %0d: TLAST %0d, trailer due at beat %0d",
                 bus_line,
                 bus_beat,
                 tlast,
                 last_beat
                 ));
        end
        if (tlast) begin
          bus_line++;
          bus_beat = 0;
        end else begin
          bus_beat++;
        end
      end
    end
    if (rst_n && line_done_valid) slot_valid[line_done_slot] <= 1'b0;
    if (rst_n && overrun_drop) report("unexpected overrun");
  end

  // END
  initial begin
    int last_period;
    wait (rst_n);
    #1;
    last_period = lines[num_lines-1].fire + L_MAX + OUTPUT_OFFSET + lines[num_lines-1].discard +
        lines[num_lines-1].n + 200;
    wait (int'(tb.period) == last_period);
    fork
      wait (idle);
      #100us;
    join_any
    $fclose(trace);
    if (!idle) $fatal(1, "packer not idle at the end");
    if (iq_line != num_lines || bus_line != num_lines) begin
      $fatal(1, "%0d of %0d lines reached the packer, %0d packets closed", iq_line, num_lines,
             bus_line);
    end
    if (errors != 0) $fatal(1, "%0d line-order errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
