// SELF-TEST MODEL, written from the self-test specification
localparam int ST_RUNNING = 0;
localparam int ST_DONE = 1;
localparam int ST_PASS = 2;
localparam int ST_FAIL = 3;
localparam int ST_TIMEOUT = 4;
localparam int TEST_BEATS = 67;
localparam int ECHO_FIRST = -16;
localparam int ECHO_LAST = 767;
localparam int TEST_TIMEOUT = 4096;
localparam logic [31:0] EXPECTED_SIGNATURE =
    lbf_selftest_sig_pkg::SELFTEST_SIGNATURE[NUM_CHANNELS/lbf_selftest_sig_pkg::SIGNATURE_STEP-1];

localparam int ARRIVAL_MODEL[16] = '{101, 97, 92, 89, 86, 83, 81, 80, 80, 81, 82, 85, 88, 91, 95, 99};
localparam int PULSE_MODEL[5] = '{-400, 900, 1800, 900, -400};
localparam int SIN_MODEL[4] = '{-28_107_284, -9_370_046, 9_370_046, 28_107_284};
localparam int COS_MODEL[4] = '{1_073_373_879, 1_073_700_939, 1_073_700_939, 1_073_373_879};
localparam int LEVEL_FACTOR_MODEL[8] = '{0, 1, 1, -2, 1, -1, 1, -1};

function automatic int echo_model(int lane, int k);
  int level;
  if (lane < 16) begin
    for (int j = 0; j < 5; j++) begin
      if (k == ARRIVAL_MODEL[lane] - 2 + j) return PULSE_MODEL[j];
    end
    return 0;
  end
  level = ((lane / 2) % 2 == 1) ? 341 : 682;
  return LEVEL_FACTOR_MODEL[lane / 16] * ((lane % 2 == 1) ? -level : level);
endfunction

// Reflected CRC-32 register after the eight bytes of one beat, least significant byte first.
function automatic logic [31:0] crc_beat(input logic [31:0] state, input logic [63:0] beat);
  logic [31:0] crc;
  crc = state;
  for (int k = 0; k < 8; k++) begin
    crc = crc ^ 32'(beat[8*k+:8]);
    for (int j = 0; j < 8; j++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
  end
  return crc;
endfunction

// A last beat whose low 32 bits bring the signature to want, by Gaussian elimination over
// the affine map from those bits to the CRC register.
function automatic logic [63:0] forge_beat(input logic [31:0] state, input logic [31:0] want);
  logic [31:0] base;
  logic [31:0] column[32];
  logic [32:0] rows[32];
  logic [32:0] swap;
  logic [31:0] solution;
  int pivot;
  base = crc_beat(state, '0);
  for (int i = 0; i < 32; i++) column[i] = crc_beat(state, 64'(1) << i) ^ base;
  for (int r = 0; r < 32; r++) begin
    rows[r][32] = ~want[r] ^ base[r];
    for (int i = 0; i < 32; i++) rows[r][i] = column[i][r];
  end
  for (int k = 0; k < 32; k++) begin
    pivot = -1;
    for (int r = k; r < 32; r++) if (pivot < 0 && rows[r][k]) pivot = r;
    if (pivot < 0) $fatal(1, "signature map not invertible");
    swap = rows[k];
    rows[k] = rows[pivot];
    rows[pivot] = swap;
    for (int r = 0; r < 32; r++) if (r != k && rows[r][k]) rows[r] = rows[r] ^ rows[k];
  end
  for (int r = 0; r < 32; r++) solution[r] = rows[r][32];
  return {32'd0, solution};
endfunction

// PACKER STAND-IN FOR THE TEST LINE AND ECHO RECORDER
int test_admissions;
int test_admit_slot;
int test_fire_period;
int test_admit_cycle;
logic [31:0] test_crc;  // register value over the beats fed during the test line
bit forge_pass;
int echo_first_period;
int echo_last_period;
int echo_errors;

task automatic check_test_desc(input lbf_desc_t d, input int slot);
  if (slot_valid != (NUM_SLOTS'(1) << slot)) fail("test line not alone in the slots");
  if (d.line_index != 0 || d.generation != 0) fail("test line index or generation");
  if (d.entry.num_samples != 256 || d.entry.decimation != DEC_8 ||
      d.entry.partitions_m1 != 0 || d.entry.discard != 0 || d.entry.t0 != 0 ||
      d.entry.latency != 512)
    fail("test line entry");
  for (int b = 0; b < NUM_BEAMS; b++) begin
    if (d.entry.beam[b].origin != '0 || 32'(d.entry.beam[b].sin_theta) != 32'(SIN_MODEL[b]) ||
        32'(d.entry.beam[b].cos_theta) != 32'(COS_MODEL[b]))
      fail($sformatf("test line beam %0d", b));
  end
  if (d.num_blocks != 2) fail("test line blocks");
  if (int'(d.fire_period) != int'(period_q)) fail("test line fire period");
  if (dead_mask[slot] !== '0) fail("test line dead mask not empty");
  if (line_status[slot] != '0) fail("test line status not cleared");
  test_admissions++;
  test_admit_slot = slot;
  test_fire_period = int'(d.fire_period);
  test_admit_cycle = int'(cycle);
  fork
    feed_test_beats();
  join_none
endtask

// The beats of the test line, fed one a cycle, a few cycles after admission.
task automatic feed_test_beats();
  logic [63:0] beat;
  logic [31:0] state;
  state = 32'hFFFF_FFFF;
  wait_cycles(5);
  for (int i = 0; i < TEST_BEATS; i++) begin
    beat = {$urandom, $urandom};
    if (forge_pass && i == TEST_BEATS - 1) beat = forge_beat(state, EXPECTED_SIGNATURE);
    state = crc_beat(state, beat);
    @(negedge clk);
    sig_valid = 1'b1;
    sig_data  = beat;
  end
  @(negedge clk);
  sig_valid = 1'b0;
  test_crc  = state;
endtask

// Beats outside a test line must not enter the signature.
task automatic stray_beats(input int count);
  repeat (count) begin
    @(negedge clk);
    sig_valid = 1'b1;
    sig_data  = {$urandom, $urandom};
  end
  @(negedge clk);
  sig_valid = 1'b0;
endtask

// Checks the injection of every tick cycle against the model, once the test fire is known.
int echo_periods[$];
logic signed [SAMPLE_W-1:0] echo_values[$][NUM_CHANNELS];

always @(negedge clk) begin
  if (rst_n && tick_q && echo_valid === 1'b1) begin
    echo_periods.push_back(int'(period_q));
    echo_values.push_back(echo_sample);
  end
end

task automatic check_echo();
  int k;
  if (echo_periods.size() == 0) begin
    fail("no echo injected");
    return;
  end
  if (echo_periods[0] != test_fire_period + ECHO_FIRST) fail("echo does not start at F - 16");
  if (echo_periods[$] != test_fire_period + ECHO_LAST) fail("echo does not end at F + 767");
  if (echo_periods.size() != ECHO_LAST - ECHO_FIRST + 1) fail("echo periods not contiguous");
  for (int i = 0; i < echo_periods.size(); i++) begin
    k = echo_periods[i] - test_fire_period;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(echo_values[i][c]) != echo_model(c, k) && echo_errors < 5) begin
        fail($sformatf("echo lane %0d at F + %0d: %0d, expected %0d", c, k, echo_values[i][c],
                       echo_model(c, k)));
        echo_errors++;
      end
    end
  end
  echo_periods.delete();
  echo_values.delete();
endtask

task automatic wait_selftest_done(input int limit = 20000);
  logic [31:0] data;
  int polls;
  polls = 0;
  do begin
    rd(A_SELFTEST_STATUS, data);
    polls++;
    if (polls > limit) $fatal(1, "self-test never ends");
  end while (!data[ST_DONE]);
endtask

task automatic expect_result(input bit pass, input bit timeout = 1'b0);
  logic [31:0] want;
  want = 32'(1 << ST_DONE) | 32'(1 << (pass ? ST_PASS : ST_FAIL)) | 32'(timeout) << ST_TIMEOUT;
  expect_reg("SELFTEST_STATUS", A_SELFTEST_STATUS, want);
  expect_reg("SELFTEST_SIGNATURE", A_SELFTEST_SIGNATURE, ~test_crc);
  expect_reg("IRQ_RAW self-test done", A_IRQ_RAW, 32'(1 << I_SELFTEST), 32'(1 << I_SELFTEST));
  wr(A_IRQ_RAW, 32'(1 << I_SELFTEST));
endtask

// REQUESTED SELF-TEST
task automatic test_selftest();
  logic [31:0] status;
  logic [31:0] refused_word;
  int p;
  int refused;
  int gen_before;
  int test_slot;
  int admitted_before;
  int request_fire_period;

  random_image(0, 256);
  random_image(1, 256);
  first_commit(0);
  load_shadow(1);
  gen_before = model_generation;
  wr(A_DEAD_MASK, 32'h0000_00C3);
  dead_mask_model = NUM_CHANNELS'(32'h0000_00C3);
  wr(A_LANE_OFFSET + 8, 32'h0000_0123);
  packer_latency = 1500;

  // a request while two lines are in flight waits for both
  p = int'(period_q) + 20;
  fire_expect(p, 3, 1);
  fire_expect(p + 1280, 4, 1);
  stray_beats(20);
  wr(A_CTRL, 32'(1 << SELFTEST));
  expect_reg("SELFTEST_STATUS while waiting", A_SELFTEST_STATUS, 32'(1 << ST_RUNNING));

  // a commit requested while the test waits arms, and the first refused fire swaps it
  commit_and_check(crc_of(1), status);
  if (!status[S_ARMED]) fail("commit not armed while lines are in flight");
  fire_at(p + 2600, 5);
  model_swap();
  fire_at(p + 2700, 6);
  wait_cycles(12);
  if (admitted != 2) fail("fire admitted while a self-test waits");
  expect_reg("FIRE_REFUSED while waiting", A_FIRE_REFUSED, 2);
  expect_reg("FIRE_DROPPED while waiting", A_FIRE_DROPPED, 0);
  expect_reg("GENERATION after the swap", A_GENERATION, 32'(gen_before + 1));
  if (test_admissions != 0) fail("test line admitted with lines in flight");

  // the test line follows the last line, alone
  while (test_admissions == 0) @(negedge clk);
  if (int'(period_q) - (p + 1280 + packer_latency) < 16) fail("test line without a lead-in");
  read_status(status);
  if (status[S_BUSY]) fail("test line makes the shadow busy");

  // fires and a second request during the test
  fire_at(test_fire_period + 100, 7);
  wr(A_CTRL, 32'(1 << SELFTEST));
  wait_cycles(12);
  expect_reg("FIRE_REFUSED during the test", A_FIRE_REFUSED, 3);
  wait_selftest_done();
  if (test_admissions != 1) fail("second request started another test line");
  stray_beats(20);
  expect_result(EXPECTED_SIGNATURE == ~test_crc);
  check_echo();

  // the test changed neither the generation nor the drop records
  expect_reg("GENERATION after the test", A_GENERATION, 32'(gen_before + 1));
  expect_reg("FIRE_DROPPED after the test", A_FIRE_DROPPED, 0);
  expect_reg("LAST_DROP after the test", A_LAST_DROP, 0);

  // admission resumes
  fire_expect(int'(period_q) + 20, 8, 1);
  drain_lines();

  // a fire in the request cycle is evaluated and admitted, and the test waits for its line;
  // a fire in the next cycle is refused
  rd(A_FIRE_REFUSED, refused_word);
  refused = int'(refused_word);
  admitted_before = admitted;
  fork
    wr(A_CTRL, 32'(1 << SELFTEST));
    begin
      do @(negedge clk); while (!(psel && penable && pready));
      @(negedge clk);
      request_fire_period = int'(period_q);
      fire_this_cycle(11);
      fire_this_cycle(12);
    end
  join
  wait_cycles(12);
  if (admitted != admitted_before + 1 || last_desc.line_index != 11)
    fail("fire in the request cycle not admitted");
  expect_reg("FIRE_REFUSED after the request cycle", A_FIRE_REFUSED, 32'(refused + 1));
  if (test_admissions != 1) fail("test line admitted with the request-cycle line in flight");
  wait_selftest_done();
  if (test_fire_period - request_fire_period < packer_latency)
    fail("test line before the request-cycle line left");
  expect_result(EXPECTED_SIGNATURE == ~test_crc);
  check_echo();
  drain_lines();

  // a signature that matches the constant passes
  forge_pass = 1'b1;
  wr(A_CTRL, 32'(1 << SELFTEST));
  wait_selftest_done();
  expect_result(1'b1);
  check_echo();
  forge_pass = 1'b0;

  // a test line that never finishes fails at the time-out, which releases its slot; a fire
  // in the time-out cycle is refused and one in the next cycle is admitted
  packer_hold = 1'b1;
  rd(A_FIRE_REFUSED, refused_word);
  refused = int'(refused_word);
  wr(A_CTRL, 32'(1 << SELFTEST));
  while (test_admissions != 4) @(negedge clk);
  test_slot = test_admit_slot;
  admitted_before = admitted;
  while (!selftest_release) @(negedge clk);
  if (int'(period_q) - test_fire_period != TEST_TIMEOUT) fail("time-out not at F + 4096");
  if (!tick_q) fail("time-out outside a tick cycle");
  fire_this_cycle(9);
  if (slot_valid[test_slot]) fail("test slot kept after the time-out");
  if (in_flight.size() != 0) fail("stand-in still holds the test line");
  fire_this_cycle(10);
  packer_hold = 1'b0;
  wait_cycles(12);
  if (admitted != admitted_before + 1 || last_desc.line_index != 10)
    fail("line after the time-out not admitted");
  wait_selftest_done();
  expect_result(1'b0, 1'b1);
  expect_reg("FIRE_REFUSED after the time-out", A_FIRE_REFUSED, 32'(refused + 1));
  expect_reg("FIRE_DROPPED after the time-out", A_FIRE_DROPPED, 0);
  drain_lines();
  echo_periods.delete();
  echo_values.delete();

  // reset in mid-test, then the status reads zero in the first access after it
  wr(A_CTRL, 32'(1 << SELFTEST));
  while (test_admissions != 5) @(negedge clk);
  wait_cycles(100);
  reset_and_access(A_SELFTEST_STATUS, status);
  check32("SELFTEST_STATUS in the first access after reset", status, 0);
  expect_reg("SELFTEST_SIGNATURE after reset", A_SELFTEST_SIGNATURE, 0);
  wait_cycles(4000);
  if (slot_valid != '0 || echo_valid !== 1'b0) fail("test restarted after reset");
endtask

// POWER-ON SELF-TEST
task automatic test_selftest_post();
  logic [31:0] status;
  @(negedge clk);
  rst_n = 1'b0;
  post_en = 1'b1;
  wait_cycles(3);
  rst_n = 1'b1;
  @(negedge clk);
  post_en = 1'b0;
  expect_reg("SELFTEST_STATUS after reset", A_SELFTEST_STATUS, 32'(1 << ST_RUNNING));

  // a fire and host writes during the power-on test do not disturb it
  random_image(0, 20);
  fire_now(1);
  for (int word = 'h1000; word < 'h1000 + NUM_CHANNELS; word++) begin
    wr(SHADOW + 18'(4 * word), images[0][word]);
  end
  wait_selftest_done();
  expect_result(EXPECTED_SIGNATURE == ~test_crc);
  check_echo();
  if (test_admissions != 1) fail("power-on test line not admitted once");
  expect_reg("FIRE_REFUSED", A_FIRE_REFUSED, 1);
  read_status(status);
  if (status[S_VALID]) fail("self-test validated a bank");
  expect_reg("GENERATION", A_GENERATION, 0);
endtask

// START DEPTH WRITE CHECK
task automatic test_start_depth();
  localparam int DEPTH_WORD = 'h1101;
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] rdata;
  bit err;

  random_image(0, 20);
  images[0][DEPTH_WORD] = 32'hABCD_0020;
  load_shadow(0);
  expect_reg("START_DEPTH", SHADOW + 18'(4 * DEPTH_WORD), 32'hABCD_0020);

  // refused: below the minimum, with or without upper bits, and partial strobes
  wr_err(SHADOW + 18'(4 * DEPTH_WORD), 32'h0000_001F);
  wr_err(SHADOW + 18'(4 * DEPTH_WORD), 32'hFFFF_F000);
  wr_err(SHADOW + 18'(4 * DEPTH_WORD), 32'h0000_0000);
  for (int strb = 0; strb < 16; strb++) begin
    if (strb[1:0] == 2'b11) continue;
    apb(1'b1, SHADOW + 18'(4 * DEPTH_WORD), 32'h5555_0FFF, 4'(strb), rdata, err);
    if (!err) fail($sformatf("START_DEPTH write with strobes %04b not refused", strb));
  end
  expect_reg("START_DEPTH after refused writes", SHADOW + 18'(4 * DEPTH_WORD), 32'hABCD_0020);

  // accepted: the minimum, the maximum, and a write with both low strobes only
  wr(SHADOW + 18'(4 * DEPTH_WORD), 32'h0000_0FFF);
  wr(SHADOW + 18'(4 * DEPTH_WORD), 32'h1234_0021, 4'b0011);
  images[0][DEPTH_WORD] = 32'h0000_0021;
  expect_reg("START_DEPTH low strobes", SHADOW + 18'(4 * DEPTH_WORD), 32'h0000_0021);

  // the neighbouring words take any value
  wr(SHADOW + 18'(4 * (DEPTH_WORD + 1)), 32'h0000_0001);
  images[0][DEPTH_WORD+1] = 32'h0000_0001;
  wr(SHADOW + 18'(4 * (DEPTH_WORD - 1)), 32'(images[0][DEPTH_WORD-1]), 4'b0001);

  // a refused write during a check does not abort the commit
  wr(A_IRQ_ENABLE, IRQ_ALL);
  wr(A_CRC_EXPECTED, crc_of(0));
  wr(A_CTRL, 32'(1 << COMMIT));
  wr_err(SHADOW + 18'(4 * DEPTH_WORD), 32'h0000_0010);
  wait_check(status);
  if (!status[S_VALID]) fail("commit aborted by a refused start-depth write");
  expect_reg("IRQ_RAW", A_IRQ_RAW, 32'(1 << I_DONE));
  model_swap();
  check_tables(1);
  data = 32'(bank_regs[1].start_depth);
  check32("active start depth", data, 32'h21);
endtask
