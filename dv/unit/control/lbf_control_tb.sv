module lbf_control_tb;
  import lbf_pkg::*;

  parameter int unsigned NUM_CHANNELS = 16;

  // ADDRESS MAP
  localparam int unsigned IMAGE_WORDS = 'h1800;
  localparam logic [17:0] SHADOW = 18'h1_0000;
  localparam logic [17:0] A_ID = 18'h000;
  localparam logic [17:0] A_PARAMS = 18'h004;
  localparam logic [17:0] A_CTRL = 18'h008;
  localparam logic [17:0] A_STATUS = 18'h00C;
  localparam logic [17:0] A_GENERATION = 18'h010;
  localparam logic [17:0] A_CRC_EXPECTED = 18'h014;
  localparam logic [17:0] A_CRC_COMPUTED = 18'h018;
  localparam logic [17:0] A_LAST_DROP = 18'h01C;
  localparam logic [17:0] A_IRQ_RAW = 18'h020;
  localparam logic [17:0] A_IRQ_ENABLE = 18'h024;
  localparam logic [17:0] A_IRQ_STATUS = 18'h028;
  localparam logic [17:0] A_FIRE_REFUSED = 18'h030;
  localparam logic [17:0] A_FIRE_DROPPED = 18'h034;
  localparam logic [17:0] A_LINES_DROPPED = 18'h038;
  localparam logic [17:0] A_MASKED_TAPS = 18'h03C;
  localparam logic [17:0] A_TRACKING_FAULTS = 18'h040;
  localparam logic [17:0] A_CASCADE = 18'h044;
  localparam logic [17:0] A_CAS_LATE = 18'h048;
  localparam logic [17:0] A_SELFTEST_STATUS = 18'h058;
  localparam logic [17:0] A_SELFTEST_SIGNATURE = 18'h05C;
  localparam logic [17:0] A_DEAD_MASK = 18'h080;
  localparam logic [17:0] A_LANE_OFFSET = 18'h100;
  localparam logic [17:0] A_RAMP_FAIL = 18'h300;
  localparam logic [17:0] A_RAMP_ERRORS = 18'h400;

  localparam int FREEZE = 0;
  localparam int COMMIT = 1;
  localparam int SELFTEST = 2;
  localparam int TEST_PATTERN = 3;

  localparam int S_FROZEN = 0;
  localparam int S_BUSY = 1;
  localparam int S_PENDING = 2;
  localparam int S_ARMED = 3;
  localparam int S_VALID = 4;
  localparam int S_ACTIVE = 5;
  localparam int S_STROBE = 6;
  localparam int S_FREEZING = 7;

  localparam int I_LINE_DROP = 0;
  localparam int I_OVERRUN = 1;
  localparam int I_CRC_FAIL = 2;
  localparam int I_ABORT = 3;
  localparam int I_DONE = 4;
  localparam int I_FROZEN = 5;
  localparam int I_STROBE = 6;
  localparam int I_RAMP = 7;
  localparam int I_TRACKING = 8;
  localparam int I_SELFTEST = 10;
  localparam logic [31:0] IRQ_ALL = 32'h7FF;

  localparam int ARM_DELAY = 1323 + NUM_CHANNELS / 4;  // commit request to armed, cycles
  localparam int MODEL_TAIL = 586;  // last block slot to packer done, periods

  // CLOCK, RESET AND TIME BASE
  logic clk;
  logic rst_n;
  logic tick_q;
  logic [PERIOD_W-1:0] period_q;
  int unsigned cycle;
  lbf_timebase_t tb;

  initial begin
    clk = 1'b0;
    forever #8 clk = ~clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q   <= 1'b0;
      period_q <= '0;
    end else begin
      tick_q <= !tick_q;
      if (!tick_q) begin
        period_q <= period_q + 1;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  assign tb.tick   = tick_q;
  assign tb.period = period_q;

  // DUT
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic tx_fire;
  logic [LINE_INDEX_W-1:0] tx_line;
  logic [NUM_SLOTS-1:0] slot_valid;
  lbf_desc_t desc[NUM_SLOTS];
  logic [NUM_CHANNELS-1:0] dead_mask[NUM_SLOTS];
  lbf_line_status_t line_status[NUM_SLOTS];
  logic admit_valid;
  logic [SLOT_W-1:0] admit_slot;
  logic refuse_drop;
  logic line_done_valid;
  logic [SLOT_W-1:0] line_done_slot;
  logic overrun_drop;
  logic packer_idle;
  lbf_point_t elem[NUM_BANKS][NUM_CHANNELS];
  logic [APOD_W-1:0] apod[NUM_BANKS][APOD_TABLE_LEN];
  logic [GAIN_W-1:0] gain[NUM_BANKS][GAIN_TABLE_LEN];
  lbf_bank_regs_t bank_regs[NUM_BANKS];
  logic coef_req_valid;
  logic coef_req_bank;
  logic [BIN_W-1:0] coef_req_bin;
  lbf_coef_set_t coef;
  logic signed [SAMPLE_W-1:0] lane_offset[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] live_dead_mask;
  logic test_pattern_en;
  logic strobe_error;
  logic [NUM_CHANNELS-1:0] ramp_fail;
  logic [15:0] ramp_errors[NUM_CHANNELS];
  logic fe_status_valid;
  logic [SLOT_W-1:0] fe_status_slot;
  lbf_line_status_t fe_status;
  logic [CAS_K_W-1:0] cas_k;
  logic cas_enable;
  logic irq;
  logic post_en;
  logic echo_valid;
  logic signed [SAMPLE_W-1:0] echo_sample[NUM_CHANNELS];
  logic sig_valid;
  logic [AXIS_W-1:0] sig_data;
  logic selftest_release;

  lbf_control #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .tb_i             (tb),
      .paddr_i          (paddr),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .tx_fire_i        (tx_fire),
      .tx_line_i        (tx_line),
      .slot_valid_o     (slot_valid),
      .desc_o           (desc),
      .dead_mask_o      (dead_mask),
      .status_o         (line_status),
      .admit_valid_o    (admit_valid),
      .admit_slot_o     (admit_slot),
      .refuse_drop_o    (refuse_drop),
      .line_done_valid_i(line_done_valid),
      .line_done_slot_i (line_done_slot),
      .overrun_drop_i   (overrun_drop),
      .packer_idle_i    (packer_idle),
      .elem_o           (elem),
      .apod_o           (apod),
      .gain_o           (gain),
      .bank_regs_o      (bank_regs),
      .coef_req_valid_i (coef_req_valid),
      .coef_req_bank_i  (coef_req_bank),
      .coef_req_bin_i   (coef_req_bin),
      .coef_o           (coef),
      .lane_offset_o    (lane_offset),
      .live_dead_mask_o (live_dead_mask),
      .test_pattern_en_o(test_pattern_en),
      .strobe_error_i   (strobe_error),
      .ramp_fail_i      (ramp_fail),
      .ramp_errors_i    (ramp_errors),
      .fe_status_valid_i(fe_status_valid),
      .fe_status_slot_i (fe_status_slot),
      .fe_status_i      (fe_status),
      .cas_k_o          (cas_k),
      .cas_enable_o     (cas_enable),
      .cas_status_valid_i(1'b0),
      .cas_status_slot_i('0),
      .cas_status_i     ('0),
      .cas_late_i       (1'b0),
      .cas_mismatch_i   (1'b0),
      .cas_stale_i      (1'b0),
      .cas_overflow_i   (1'b0),
      .irq_o            (irq),
      .post_en_i        (post_en),
      .echo_valid_o     (echo_valid),
      .echo_sample_o    (echo_sample),
      .sig_valid_i      (sig_valid),
      .sig_data_i       (sig_data),
      .selftest_release_o(selftest_release)
  );

  // CHECKS
  int errors;

  task automatic fail(input string message);
    $error("t=%0t cycle %0d: %s", $time, cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  task automatic check32(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) fail($sformatf("%s: got 0x%08x, expected 0x%08x", what, got, want));
  endtask

  // BANK IMAGES AND CRC MODEL
  logic [31:0] images[8][IMAGE_WORDS];

  function automatic bit mapped(int word);
    return word < 'h1000 || (word >= 'h1000 && word < 'h1000 + NUM_CHANNELS) ||
        (word >= 'h1080 && word < 'h1110) || (word >= 'h1400 && word < 'h1800);
  endfunction

  function automatic logic [31:0] stored_bits(int word);
    return (word >= 'h1080 && word < 'h1100) ? 32'h0000_FFFF : 32'hFFFF_FFFF;
  endfunction

  // Byte-wise reflected CRC-32, written from the bank image definition.
  function automatic logic [31:0] crc_of(int index);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int word = 0; word < IMAGE_WORDS; word++) begin
      if (!mapped(word)) continue;
      for (int k = 0; k < 4; k++) begin
        crc = crc ^ 32'(images[index][word][8*k+:8]);
        for (int j = 0; j < 8; j++) begin
          crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

  function automatic void scan_entry(int index, int line, int n, int dec, int partitions, int d,
                                     int l, logic [15:0] t0);
    int base;
    base = 16 * line;
    images[index][base] = (32'($urandom) & 32'hF800_0000) | (32'(d) << 18) |
        (32'(partitions - 1) << 16) | (32'(dec) << 14) | 32'(n);
    images[index][base+1] = {6'($urandom), 10'(l), t0};
    for (int w = 2; w < 16; w++) images[index][base+w] = $urandom;
  endfunction

  function automatic void random_image(int index, int num_lines);
    for (int word = 0; word < IMAGE_WORDS; word++) begin
      images[index][word] = mapped(word) ? ($urandom & stored_bits(word)) : 32'd0;
    end
    for (int e = 0; e < 256; e++) begin
      scan_entry(index, e, 128 * (1 + e % 8), 1 + e % 3, 1 + e % 4, e % 100, 464 + e,
                 16'($urandom));
    end
    images[index]['h1100] = 32'(num_lines);
    images[index]['h1101][11:0] = 12'($urandom_range(32, 4095));
  endfunction

  function automatic int blocks_of(int n, int d);
    return (n + d - 1) / 128 + 1;
  endfunction

  // APB MASTER
  event apb_first_access;
  event apb_last_access;
  int   apb_wait_cycles;

  task automatic apb(input bit write, input logic [17:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = wdata;
    pstrb = strb;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    ->apb_first_access;
    apb_wait_cycles = 0;
    while (!(pready === 1'b1) && rst_n) begin
      @(negedge clk);
      apb_wait_cycles++;
      if (apb_wait_cycles > 50) $fatal(1, "APB transfer to 0x%05x never completes", addr);
    end
    ->apb_last_access;
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwdata = 32'($urandom);
  endtask

  task automatic wr(input logic [17:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (err) fail($sformatf("write to 0x%05x refused", addr));
  endtask

  task automatic wr_err(input logic [17:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    if (!err) fail($sformatf("write to 0x%05x not refused", addr));
  endtask

  task automatic rd(input logic [17:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, '0, data, err);
    if (err) fail($sformatf("read of 0x%05x refused", addr));
  endtask

  task automatic rd_err(input logic [17:0] addr);
    logic [31:0] data;
    bit err;
    apb(1'b0, addr, '0, '0, data, err);
    if (!err) fail($sformatf("read of 0x%05x not refused", addr));
    check32("refused read data", data, '0);
  endtask

  task automatic expect_reg(input string name, input logic [17:0] addr, input logic [31:0] want,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    rd(addr, data);
    check32(name, data & mask, want & mask);
  endtask

  task automatic read_status(output logic [31:0] status);
    rd(A_STATUS, status);
  endtask

  // BANK MODEL
  int bank_image[2];  // image held by each physical bank, -1 when unknown
  int gen_image[int];  // image committed as each generation
  int model_active;
  int model_generation;

  task automatic load_shadow(input int index);
    for (int word = 0; word < IMAGE_WORDS; word++) begin
      if (mapped(word)) wr(SHADOW + 18'(4 * word), images[index][word]);
    end
    bank_image[1-model_active] = index;
  endtask

  task automatic write_shadow_word(input int index, input int word, input logic [31:0] value);
    images[index][word] = value & stored_bits(word);
    wr(SHADOW + 18'(4 * word), value);
  endtask

  // Starts a commit of the shadow and waits for the check to end. Returns the STATUS value.
  task automatic commit_and_check(input logic [31:0] expected, output logic [31:0] status);
    wr(A_CRC_EXPECTED, expected);
    wr(A_CTRL, 32'(1 << COMMIT) | (32'(freeze_model) << FREEZE));
    wait_check(status);
  endtask

  // An idle sequencer swaps in the first armed cycle, which a poll may just catch.
  task automatic wait_check(output logic [31:0] status);
    do begin
      read_status(status);
    end while (status[S_PENDING]);
    if (status[S_ARMED]) read_status(status);
  endtask

  // A swap observed by the test moves the model.
  task automatic model_swap();
    model_active = 1 - model_active;
    model_generation++;
    gen_image[model_generation] = bank_image[model_active];
  endtask

  // FIRE DRIVER
  int fire_line_at_cycle [int];
  int fire_line_at_period[int];

  task automatic fire(input int line);
    @(negedge clk);
    tx_fire = 1'b1;
    tx_line = 8'(line);
    fire_line_at_cycle[cycle] = line;
    fire_line_at_period[period_q] = line;
    @(negedge clk);
    tx_fire = 1'b0;
    tx_line = 8'($urandom);
  endtask

  // A fire sampled at the end of the current cycle, driven from its falling edge.
  task automatic fire_this_cycle(input int line);
    tx_fire = 1'b1;
    tx_line = 8'(line);
    fire_line_at_cycle[cycle] = line;
    fire_line_at_period[period_q] = line;
    @(negedge clk);
    tx_fire = 1'b0;
    tx_line = 8'($urandom);
  endtask

  task automatic wait_period(input int period);
    if (int'(period_q) > period) $fatal(1, "period %0d already passed at %0d", period, period_q);
    while (!(period_q == PERIOD_W'(period) && tick_q)) @(negedge clk);
  endtask

  task automatic wait_period_at_least(input int period);
    while (int'(period_q) < period) @(negedge clk);
  endtask

  task automatic fire_at(input int period, input int line);
    wait_period(period);
    tx_fire = 1'b1;
    tx_line = 8'(line);
    fire_line_at_cycle[cycle] = line;
    fire_line_at_period[period_q] = line;
    @(negedge clk);
    tx_fire = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // ADMISSION MONITOR AND PACKER STAND-IN
  typedef struct {
    int slot;
    int done_period;
  } line_t;

  line_t in_flight[$];
  int admitted;
  int drop_pulses;
  lbf_desc_t last_desc;
  int packer_latency;  // periods from fire to line done, 0 for the schedule model
  bit packer_hold;
  bit packer_busy;
  logic [NUM_CHANNELS-1:0] dead_mask_model;
  bit freeze_model;

  task automatic check_desc(input lbf_desc_t d, input int slot);
    int index;
    int base;
    logic [31:0] w0;
    logic [31:0] w1;
    if (d.bank == BANK_SELFTEST) begin
      check_test_desc(d, slot);
      return;
    end
    if (!gen_image.exists(int'(d.generation))) begin
      fail($sformatf("line %0d admitted with unknown generation %0d", d.line_index, d.generation));
      return;
    end
    index = gen_image[int'(d.generation)];
    base = 16 * int'(d.line_index);
    w0 = images[index][base];
    w1 = images[index][base+1];
    if (d.bank != (d.generation[0] ? BANK_1 : BANK_0))
      fail("descriptor bank and generation differ");
    if (d.entry.num_samples != w0[13:0] || d.entry.decimation != lbf_dec_e'(w0[15:14]) ||
        d.entry.partitions_m1 != w0[17:16] || d.entry.discard != w0[26:18] ||
        d.entry.t0 != w1[15:0] || d.entry.latency != w1[25:16]) begin
      fail($sformatf(
           "line %0d generation %0d: entry differs from its bank image", d.line_index, d.generation
           ));
    end
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (d.entry.beam[b].origin != images[index][base+2+3*b] ||
          32'(d.entry.beam[b].sin_theta) != images[index][base+3+3*b] ||
          32'(d.entry.beam[b].cos_theta) != images[index][base+4+3*b]) begin
        fail($sformatf("line %0d: beam %0d geometry differs", d.line_index, b));
      end
    end
    if (int'(d.num_blocks) != blocks_of(int'(w0[13:0]), int'(w0[26:18]))) fail("num_blocks");
    if (!fire_line_at_period.exists(
            int'(d.fire_period)
        ) || fire_line_at_period[int'(d.fire_period)] != int'(d.line_index)) begin
      fail($sformatf("line %0d: fire period %0d not the fire's", d.line_index, d.fire_period));
    end
    if (!fire_line_at_cycle.exists(
            int'(cycle) - 8
        ) || fire_line_at_cycle[int'(cycle)-8] != int'(d.line_index)) begin
      fail($sformatf("line %0d admitted, but not 8 cycles after its fire", d.line_index));
    end
    if (dead_mask[slot] !== dead_mask_model) fail("dead mask not latched at admission");
    if (line_status[slot] != '0) fail("slot status not cleared at admission");
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (admit_valid) begin
        int latency;
        lbf_desc_t d;
        d = desc[admit_slot];
        check_desc(d, int'(admit_slot));
        latency = packer_latency != 0 ? packer_latency :
            int'(L_MAX) + 128 * int'(d.num_blocks) + MODEL_TAIL;
        in_flight.push_back('{slot: int'(admit_slot), done_period: int'(period_q) + latency});
        admitted++;
        last_desc = d;
      end
      if (refuse_drop) drop_pulses++;
    end
  end

  always @(negedge clk) begin
    line_done_valid = 1'b0;
    line_done_slot  = 2'($urandom);
    // the packer drops a test line released at its time-out
    if (rst_n && selftest_release) begin
      line_t kept[$];
      foreach (in_flight[i]) begin
        if (desc[in_flight[i].slot].bank != BANK_SELFTEST) kept.push_back(in_flight[i]);
      end
      in_flight = kept;
    end
    if (rst_n && in_flight.size() > 0 && !packer_hold &&
        in_flight[0].done_period <= int'(period_q)) begin
      line_done_valid = 1'b1;
      line_done_slot  = 2'(in_flight[0].slot);
      void'(in_flight.pop_front());
    end
    packer_idle = in_flight.size() == 0 && !packer_busy;
  end

  task automatic drain_lines();
    while (in_flight.size() > 0 || slot_valid != '0) @(negedge clk);
  endtask

  // FILTER STAND-IN
  task automatic check_coefficients(input int bank);
    lbf_coef_set_t expected[$];
    int index;
    index = bank_image[bank];
    fork
      begin
        for (int k = 0; k < 128; k++) begin
          @(negedge clk);
          coef_req_valid = 1'b1;
          coef_req_bank  = 1'(bank);
          coef_req_bin   = BIN_W'(k);
        end
        @(negedge clk);
        coef_req_valid = 1'b0;
      end
      begin
        @(negedge clk);
        repeat (COEF_LAT) @(negedge clk);
        for (int k = 0; k < 128; k++) begin
          for (int lane = 0; lane < 2; lane++) begin
            for (int p = 0; p < 4; p++) begin
              check32($sformatf("coef bank %0d bin %0d lane %0d partition %0d", bank, k, lane, p),
                      32'(coef[lane][p]), images[index]['h1400+256*p+128*lane+k]);
            end
          end
          @(negedge clk);
        end
      end
    join
  endtask

  task automatic check_tables(input int bank);
    int index;
    index = bank_image[bank];
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check32($sformatf("elem %0d", c), 32'(elem[bank][c]), images[index]['h1000+c]);
    end
    for (int e = 0; e < 64; e++) begin
      check32($sformatf("apod %0d", e), 32'(apod[bank][e]), images[index]['h1080+e]);
      check32($sformatf("gain %0d", e), 32'(gain[bank][e]), images[index]['h10C0+e]);
    end
    check32("num_lines", 32'(bank_regs[bank].num_lines), 32'(images[index]['h1100][8:0]));
    check32("start_depth", 32'(bank_regs[bank].start_depth), 32'(images[index]['h1101][11:0]));
    check32("aperture_slope", 32'(bank_regs[bank].aperture_slope),
            32'(images[index]['h1102][15:0]));
    check32("nco_step", 32'(bank_regs[bank].nco_step), 32'(images[index]['h1103][15:0]));
    check32("output_shift", 32'(bank_regs[bank].output_shift), 32'(images[index]['h1104][3:0]));
  endtask

  // First good commit of image index, with no line in flight, so it swaps at once.
  task automatic first_commit(input int index);
    logic [31:0] status;
    int start;
    load_shadow(index);
    wr(A_IRQ_ENABLE, IRQ_ALL);
    start = int'(cycle);
    commit_and_check(crc_of(index), status);
    if (!status[S_VALID] || status[S_ARMED]) fail("idle commit did not swap at once");
    if (int'(cycle) - start > 1500 + 40) fail("commit took too long");
    model_swap();
    expect_reg("GENERATION", A_GENERATION, 32'(model_generation));
    expect_reg("CRC_COMPUTED", A_CRC_COMPUTED, crc_of(index));
    wr(A_IRQ_RAW, IRQ_ALL);
  endtask

  // RESET
  task automatic reset_inputs();
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tx_fire = 1'b0;
    tx_line = '0;
    overrun_drop = 1'b0;
    coef_req_valid = 1'b0;
    coef_req_bank = 1'b0;
    coef_req_bin = '0;
    strobe_error = 1'b0;
    ramp_fail = '0;
    fe_status_valid = 1'b0;
    fe_status_slot = '0;
    fe_status = '0;
    post_en = 1'b0;
    sig_valid = 1'b0;
    sig_data = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) ramp_errors[c] = 16'(c * 3 + 1);
  endtask

  task automatic reset_model();
    in_flight.delete();
    gen_image.delete();
    bank_image = '{-1, -1};
    model_active = 0;
    model_generation = 0;
    packer_hold = 1'b0;
    packer_busy = 1'b0;
    dead_mask_model = '0;
    freeze_model = 1'b0;
  endtask

  `include "lbf_selftest_tests.svh"
  `include "lbf_control_tests.svh"

  // MAIN
  string test;

  initial begin
    errors = 0;
    cycle = 0;
    admitted = 0;
    drop_pulses = 0;
    packer_latency = 0;
    reset_inputs();
    reset_model();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (!$value$plusargs("test=%s", test)) test = "apb";
    $display("control test %s, NUM_CHANNELS=%0d", test, NUM_CHANNELS);
    case (test)
      "apb": test_apb();
      "commit": test_commit();
      "crc_fail": test_crc_fail();
      "abort": test_abort();
      "busy": test_busy();
      "admission": test_admission();
      "freeze": test_freeze();
      "reset": test_reset();
      "swap_race": test_swap_race();
      "latency": test_latency();
      "zlib": test_zlib();
      "random": test_random();
      "selftest": test_selftest();
      "selftest_post": test_selftest_post();
      "start_depth": test_start_depth();
      default: $fatal(1, "unknown test %s", test);
    endcase
    wait_cycles(10);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "time-out");
  end

endmodule
