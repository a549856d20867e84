// Back-end chain testbench: framer, FFT pair, filter, back end and packer on self-test lines.
module tb_backend;
  import lbf_pkg::*;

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
      .coef_i           ('0),
      .coef_req_valid_o (),
      .coef_req_bank_o  (),
      .coef_req_bin_o   (),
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

  // LINE PLAN
  // Fires are spaced as tightly as admission allows, so blocks and outputs run back to back.
  localparam int unsigned NUM_LINES = 8;
  typedef struct {
    int slot;
    int n;
    int dec;
    int discard;
    int latency;
    int fire;
    int blocks;
    int done;
  } line_t;

  line_t lines[NUM_LINES];
  int trace;

  function automatic int num_blocks(int n, int discard);
    return (n + discard - 1) / 128 + 1;
  endfunction

  initial begin
    int fire = 100;
    int sizes[4] = '{128, 256, 512, 1024};
    for (int k = 0; k < NUM_LINES; k++) begin
      lines[k].slot = k % NUM_SLOTS;
      lines[k].n = sizes[$urandom_range(3)];
      lines[k].dec = 1 + k % 3;
      lines[k].discard = (k % 2 == 0) ? 0 : $urandom_range(511);
      lines[k].latency = $urandom_range(L_MAX, L_MIN);
      lines[k].blocks = num_blocks(lines[k].n, lines[k].discard);
      lines[k].done = 0;
      if (k > 0) begin
        int earliest;
        earliest = lines[k-1].fire + 128 * lines[k-1].blocks;
        if (lines[k-1].fire + PRI_MIN > earliest) earliest = lines[k-1].fire + PRI_MIN;
        if (lines[k-1].fire + lines[k-1].latency + lines[k-1].n + FRONT_GAP - lines[k].latency >
            earliest) begin
          earliest = lines[k-1].fire + lines[k-1].latency + lines[k-1].n + FRONT_GAP -
              lines[k].latency;
        end
        fire = earliest;
      end
      lines[k].fire = fire;
    end
  end

  // STIMULUS
  initial begin
    string path;
    if (!$value$plusargs("trace=%s", path)) path = "backend_trace.txt";
    trace = $fopen(path, "w");
    rst_n = 1'b0;
    slot_valid = '0;
    desc = '{default: '0};
    status = '{default: '0};
    bank_regs = '{default: '0};
    gain = '{default: '{default: '0}};
    bf_valid = 1'b0;
    bf_tag = '0;
    bf_sum = '0;
    tready = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  // Admission, beam sums and the sink change just after the clock edge.
  always @(posedge clk) begin
    #1;
    bf_valid = 1'b0;
    tready   = ($urandom_range(99) >= 40);
    if (rst_n && tb.tick) begin
      for (int k = 0; k < NUM_LINES; k++) begin
        int offset;
        if (tb.period == lines[k].fire) begin
          desc[lines[k].slot] = '0;
          desc[lines[k].slot].line_index = 8'(k);
          desc[lines[k].slot].generation = 16'(1000 + k);
          desc[lines[k].slot].bank = BANK_SELFTEST;
          desc[lines[k].slot].fire_period = lines[k].fire;
          desc[lines[k].slot].num_blocks = BLOCK_INDEX_W'(lines[k].blocks);
          desc[lines[k].slot].entry.num_samples = NSAMP_W'(lines[k].n);
          desc[lines[k].slot].entry.decimation = lbf_dec_e'(lines[k].dec);
          desc[lines[k].slot].entry.discard = DISCARD_W'(lines[k].discard);
          desc[lines[k].slot].entry.latency = LATENCY_W'(lines[k].latency);
          slot_valid[lines[k].slot] = 1'b1;
          $fwrite(trace, "L %0d %0d %0d %0d %0d %0d %0d\n", k, lines[k].slot, lines[k].n,
                  lines[k].dec, lines[k].discard, lines[k].latency, lines[k].fire);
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

  // MONITORS
  always @(posedge clk) begin
    if (rst_n && iq_valid) $fwrite(trace, "I %0d %0d %0d\n", tb.period, iq_tag.slot, iq_tag.index);
    if (rst_n && tvalid && tready) begin
      $fwrite(trace, "A %0d %0d %h\n", tuser, tlast, tdata);
    end
    if (rst_n && line_done_valid) begin
      slot_valid[line_done_slot] <= 1'b0;
      $fwrite(trace, "D %0d %0d\n", tb.period, line_done_slot);
    end
    if (rst_n && overrun_drop) $fatal(1, "unexpected overrun");
  end

  // END
  initial begin
    int last_period;
    wait (rst_n);
    #1;
    last_period = lines[NUM_LINES-1].fire + L_MAX + 537 + lines[NUM_LINES-1].discard +
        lines[NUM_LINES-1].n + 200;
    wait (int'(tb.period) == last_period);
    wait (idle);
    $fclose(trace);
    $display("TEST PASSED");
    $finish;
  end

endmodule
