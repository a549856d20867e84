// Unit testbench of the overlap-save framer with an identity transform in the loop.
module tb_framer;
  import lbf_pkg::*;

  localparam int unsigned LOOP_LATENCY = 411;  // forward FFT, filter, pair reorder, inverse
  localparam int unsigned RF_OFFSET = L_MAX + BLOCK_LEN + SLOT_LEAD + 335;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n;
  lbf_timebase_t tb;
  logic [NUM_SLOTS-1:0] slot_valid;
  lbf_desc_t desc[NUM_SLOTS];
  logic bf_valid;
  lbf_tag_t bf_tag;
  logic [NUM_BEAMS-1:0][SUM_W-1:0] bf_sum;
  logic fft_valid;
  lbf_blk_tag_t fft_tag;
  lbf_cplx_pair_t fft_data;
  logic ifft_valid;
  lbf_blk_tag_t ifft_tag;
  lbf_cplx_pair_t ifft_data;
  logic rf_valid;
  lbf_tag_t rf_tag;
  logic [NUM_BEAMS-1:0][RF_W-1:0] rf_beam;

  always #7.8 clk = ~clk;

  lbf_ols_framer u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tb_i        (tb),
      .slot_valid_i(slot_valid),
      .desc_i      (desc),
      .grid_delay_i('0),
      .bf_valid_i  (bf_valid),
      .bf_tag_i    (bf_tag),
      .bf_sum_i    (bf_sum),
      .fft_valid_o (fft_valid),
      .fft_tag_o   (fft_tag),
      .fft_data_o  (fft_data),
      .ifft_valid_i(ifft_valid),
      .ifft_tag_i  (ifft_tag),
      .ifft_data_i (ifft_data),
      .rf_valid_o  (rf_valid),
      .rf_tag_o    (rf_tag),
      .rf_beam_o   (rf_beam)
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
  localparam int unsigned NUM_LINES = 12;
  typedef struct {
    int slot;
    int n;
    int discard;
    int latency;
    int fire;
    int blocks;
    logic [NUM_BEAMS-1:0][SUM_W-1:0] sums[$];
  } line_t;

  line_t lines[NUM_LINES];
  int errors = 0;
  int checked_blocks = 0;
  int checked_samples = 0;

  function automatic int num_blocks(int n, int discard);
    return (n + discard - 1) / 128 + 1;
  endfunction

  initial begin
    int fire = 100;
    int sizes[5] = '{128, 256, 384, 1024, 2048};
    int unsigned reseed;
    if ($value$plusargs("reseed=%d", reseed)) void'($urandom(reseed));
    for (int k = 0; k < NUM_LINES; k++) begin
      lines[k].slot = k % NUM_SLOTS;
      lines[k].n = sizes[$urandom_range(4)];
      lines[k].discard = (k % 3 == 0) ? 511 : $urandom_range(511);
      // the last lines are full-length at the target repetition interval, no spare slot
      if (k >= NUM_LINES - 2) begin
        lines[k].n = MAX_LINE_SAMPLES;
        lines[k].discard = 511;
      end
      lines[k].latency = (k % 4 == 1) ? L_MIN : (k % 4 == 2) ? L_MAX : $urandom_range(L_MAX, L_MIN);
      lines[k].blocks = num_blocks(lines[k].n, lines[k].discard);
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
      for (int s = 0; s < lines[k].n; s++) begin
        logic [NUM_BEAMS-1:0][SUM_W-1:0] sum;
        for (int b = 0; b < NUM_BEAMS; b++) sum[b] = SUM_W'($urandom());
        lines[k].sums.push_back(sum);
      end
    end
  end

  // ADMISSION AND BEAM SUMS
  // Inputs change just after the clock edge that starts a cycle.
  initial begin
    rst_n = 1'b0;
    slot_valid = '0;
    desc = '{default: '0};
    bf_valid = 1'b0;
    bf_tag = '0;
    bf_sum = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  always @(posedge clk) begin
    #1;
    bf_valid = 1'b0;
    if (rst_n && tb.tick) begin
      for (int k = 0; k < NUM_LINES; k++) begin
        int offset;
        if (tb.period == lines[k].fire) begin
          desc[lines[k].slot] = '0;
          desc[lines[k].slot].line_index = 8'(k);
          desc[lines[k].slot].fire_period = lines[k].fire;
          desc[lines[k].slot].num_blocks = BLOCK_INDEX_W'(lines[k].blocks);
          desc[lines[k].slot].entry.num_samples = NSAMP_W'(lines[k].n);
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
          bf_sum = lines[k].sums[offset];
        end
        if (int'(tb.period) == lines[k].fire + RF_OFFSET + lines[k].discard + lines[k].n + 4) begin
          slot_valid[lines[k].slot] = 1'b0;
        end
      end
    end
  end

  // EXPECTED BLOCKS
  function automatic lbf_cplx_t half_sample(int k, int half, int i, int stream);
    lbf_cplx_t value;
    int index;
    index = 128 * half + i;
    if (half < 0 || index >= lines[k].n) return '0;
    value.re = lines[k].sums[index][2*stream];
    value.im = lines[k].sums[index][2*stream+1];
    return value;
  endfunction

  function automatic int now();
    return 2 * int'(tb.period) + (tb.tick ? 0 : 1);
  endfunction

  // Checks every forward block against its schedule and content.
  always @(negedge clk) begin
    if (rst_n) begin
      logic expect_valid;
      lbf_blk_tag_t expect_tag;
      lbf_cplx_pair_t expect_data;
      expect_valid = 1'b0;
      for (int k = 0; k < NUM_LINES; k++) begin
        int start_cycle, position, j, stream, i;
        // period S_0 begins with its tick cycle
        start_cycle = 2 * (lines[k].fire + L_MAX + BLOCK_LEN + SLOT_LEAD);
        position = 2 * int'(tb.period) + (tb.tick ? 0 : 1) - start_cycle;
        if (position >= 0 && position < 256 * lines[k].blocks) begin
          j = position / 256;
          stream = (position / 128) % 2;
          i = position % 128;
          expect_valid = 1'b1;
          expect_tag = '0;
          expect_tag.slot = SLOT_W'(lines[k].slot);
          expect_tag.block = BLOCK_INDEX_W'(j);
          expect_tag.stream = stream[0];
          expect_tag.first_block = (j == 0);
          expect_tag.last_block = (j == lines[k].blocks - 1);
          expect_tag.sop = (i == 0);
          expect_tag.eop = (i == 127);
          expect_data[0] = half_sample(k, j - 1, i, stream);
          expect_data[1] = half_sample(k, j, i, stream);
        end
      end
      if (fft_valid !== expect_valid ||
          (expect_valid && (fft_tag !== expect_tag || fft_data !== expect_data))) begin
        errors++;
        if (errors < 10) begin
          $display("period %0d tick %0d: fft valid %0d tag %h data %h, expected %0d %h %h",
                   tb.period, tb.tick, fft_valid, fft_tag, fft_data, expect_valid, expect_tag,
                   expect_data);
        end
      end
      if (expect_valid && expect_tag.eop) checked_blocks++;
    end
  end

  // IDENTITY LOOP
  // Each block comes back LOOP_LATENCY cycles after its first cycle, in bit-reversed order.
  typedef struct {
    int start;
    lbf_blk_tag_t tag;
    lbf_cplx_t data[256];
  } block_t;

  block_t filling;
  block_t queue[$];
  int in_position = 0;

  function automatic logic [6:0] bitrev7(logic [6:0] value);
    logic [6:0] result;
    for (int b = 0; b < 7; b++) result[b] = value[6-b];
    return result;
  endfunction

  always @(negedge clk) begin
    if (rst_n && fft_valid) begin
      if (fft_tag.sop) begin
        filling.start = now();
        filling.tag   = fft_tag;
        in_position   = 0;
      end
      filling.data[in_position] = fft_data[0];
      filling.data[in_position+128] = fft_data[1];
      in_position++;
      if (fft_tag.eop) queue.push_back(filling);
    end
  end

  always @(posedge clk) begin
    #1;
    ifft_valid = 1'b0;
    ifft_tag   = '0;
    ifft_data  = '0;
    if (queue.size() > 0) begin
      int t;
      t = now() - queue[0].start - LOOP_LATENCY;
      if (t >= 0 && t < 128) begin
        ifft_valid = 1'b1;
        ifft_tag = queue[0].tag;
        ifft_tag.sop = (t == 0);
        ifft_tag.eop = (t == 127);
        ifft_data[0] = queue[0].data[bitrev7(7'(t))];
        ifft_data[1] = queue[0].data[128+bitrev7(7'(t))];
        if (t == 127) void'(queue.pop_front());
      end
    end
  end

  // EXPECTED RF STREAM
  always @(negedge clk) begin
    if (rst_n) begin
      logic expect_valid;
      lbf_tag_t expect_tag;
      logic [NUM_BEAMS-1:0][RF_W-1:0] expect_beam;
      expect_valid = 1'b0;
      for (int k = 0; k < NUM_LINES; k++) begin
        int n, source;
        n = int'(tb.period) - lines[k].fire - RF_OFFSET - lines[k].discard;
        if (tb.tick && n >= 0 && n < lines[k].n) begin
          expect_valid = 1'b1;
          expect_tag.slot = SLOT_W'(lines[k].slot);
          expect_tag.index = INDEX_W'(n);
          expect_tag.first = (n == 0);
          expect_tag.last = (n == lines[k].n - 1);
          source = n + lines[k].discard;
          expect_beam = (source < lines[k].n) ? lines[k].sums[source] : '0;
        end
      end
      if (rf_valid !== expect_valid ||
          (expect_valid && (rf_tag !== expect_tag || rf_beam !== expect_beam))) begin
        errors++;
        if (errors < 10) begin
          $display("period %0d tick %0d: rf valid %0d tag %h beams %h, expected %0d %h %h",
                   tb.period, tb.tick, rf_valid, rf_tag, rf_beam, expect_valid, expect_tag,
                   expect_beam);
        end
      end
      if (expect_valid) checked_samples++;
    end
  end

  // END
  initial begin
    int last_period;
    wait (rst_n);
    last_period = lines[NUM_LINES-1].fire + RF_OFFSET + lines[NUM_LINES-1].discard +
        lines[NUM_LINES-1].n + 20;
    wait (int'(tb.period) == last_period);
    $display("%0d blocks and %0d samples checked", checked_blocks, checked_samples);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
