// Unit testbench of the ingest: time base, strobe errors, offsets, dead lanes, echo and ramp checker.
module tb_ingest #(
    parameter int unsigned NUM_CHANNELS = 16
);
  import lbf_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned SATURATE_PERIODS = 65600;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n;
  logic adc_valid;
  logic [ADC_W-1:0] adc_data[NUM_CHANNELS];
  logic signed [SAMPLE_W-1:0] lane_offset[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] dead_mask;
  logic test_pattern_en;
  logic echo_valid;
  logic signed [SAMPLE_W-1:0] echo_sample[NUM_CHANNELS];
  lbf_timebase_t tb;
  logic sample_valid;
  logic [PERIOD_W-1:0] sample_period;
  logic signed [SAMPLE_W-1:0] sample[NUM_CHANNELS];
  logic tick_next;
  logic tick_next_q;
  logic strobe_error;
  logic [NUM_CHANNELS-1:0] ramp_fail;
  logic [15:0] ramp_errors[NUM_CHANNELS];

  always #7.8 clk = ~clk;

  lbf_ingest #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .adc_valid_i      (adc_valid),
      .adc_data_i       (adc_data),
      .lane_offset_i    (lane_offset),
      .dead_mask_i      (dead_mask),
      .test_pattern_en_i(test_pattern_en),
      .echo_valid_i     (echo_valid),
      .echo_sample_i    (echo_sample),
      .tb_o             (tb),
      .tick_next_o      (tick_next),
      .sample_valid_o   (sample_valid),
      .sample_period_o  (sample_period),
      .sample_o         (sample),
      .strobe_error_o   (strobe_error),
      .ramp_fail_o      (ramp_fail),
      .ramp_errors_o    (ramp_errors)
  );

  // REFERENCE MODEL
  // Cycle model of the specification. At every clock edge it first checks the outputs of
  // the cycle that ends against its prediction, then predicts the next cycle.
  typedef enum logic [1:0] {
    UNLOCKED,
    LEAD_IN,   // phase 1 of the lock strobe's period
    PHASE0,
    PHASE1
  } model_state_e;

  model_state_e state;
  logic [PERIOD_W-1:0] period;
  logic [ADC_W-1:0] last_codes[NUM_CHANNELS];
  logic [ADC_W-1:0] period_codes[NUM_CHANNELS];
  logic period_echo;
  logic signed [SAMPLE_W-1:0] period_echo_sample[NUM_CHANNELS];
  logic expect_valid;
  logic [PERIOD_W-1:0] expect_period;
  logic signed [SAMPLE_W-1:0] expect_sample[NUM_CHANNELS];
  logic expect_error;
  logic ramp_enabled;
  logic ramp_ref_valid;
  logic [ADC_W-1:0] ramp_ref[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] pending_mismatch;
  logic [NUM_CHANNELS-1:0] expect_fail;
  int unsigned expect_errors[NUM_CHANNELS];
  int unsigned failures;
  int unsigned samples_checked;
  int unsigned strobe_errors_seen;
  int unsigned saturated_low;
  int unsigned saturated_high;
  int unsigned echo_samples;
  int unsigned dead_samples;

  function automatic logic signed [SAMPLE_W-1:0] convert(
      logic [ADC_W-1:0] code, logic signed [SAMPLE_W-1:0] offset, logic dead);
    int value;
    value = int'(code) - 2048 - int'(offset);
    if (dead) begin
      return '0;
    end
    if (value > 2047) begin
      return SAMPLE_W'(2047);
    end
    if (value < -2048) begin
      return SAMPLE_W'(-2048);
    end
    return SAMPLE_W'(value);
  endfunction

  task automatic fail(string what);
    failures++;
    if (failures < 20) begin
      $display("%t: %s", $time, what);
    end
  endtask

  task automatic model_reset();
    state = UNLOCKED;
    period = '0;
    expect_valid = 1'b0;
    expect_error = 1'b0;
    ramp_enabled = 1'b0;
    ramp_ref_valid = 1'b0;
    pending_mismatch = '0;
    expect_fail = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      expect_errors[c] = 0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      tick_next_q = 1'b0;
    end else begin
      logic tick;
      logic next_valid;
      logic next_error;

      // Check the cycle that ends
      tick = state == PHASE0;
      if (tb.tick != tick) begin
        fail($sformatf("tick %b, expected %b", tb.tick, tick));
      end
      if (tb.tick != tick_next_q) begin
        fail($sformatf("tick %b, tick_next one cycle before %b", tb.tick, tick_next_q));
      end
      tick_next_q = tick_next;
      if (tb.period != period) begin
        fail($sformatf("period %0d, expected %0d", tb.period, period));
      end
      if (strobe_error != expect_error) begin
        fail($sformatf("strobe error %b, expected %b", strobe_error, expect_error));
      end
      strobe_errors_seen += int'(strobe_error);
      if (sample_valid != expect_valid) begin
        fail($sformatf("sample valid %b, expected %b", sample_valid, expect_valid));
      end
      if (expect_valid || state == PHASE1 && period != 0) begin
        if (sample_period != expect_period) begin
          fail($sformatf("sample period %0d, expected %0d", sample_period, expect_period));
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (sample[c] != expect_sample[c]) begin
            fail($sformatf(
                 "period %0d lane %0d: sample %0d, expected %0d",
                 expect_period,
                 c,
                 sample[c],
                 expect_sample[c]
                 ));
          end
        end
        samples_checked += int'(expect_valid);
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ramp_errors[c] != 16'(expect_errors[c]) || ramp_fail[c] != expect_fail[c]) begin
          fail($sformatf(
               "lane %0d: ramp errors %0d fail %b, expected %0d %b",
               c,
               ramp_errors[c],
               ramp_fail[c],
               expect_errors[c],
               expect_fail[c]
               ));
        end
      end

      // Predict the next cycle
      next_valid = 1'b0;
      next_error = 1'b0;
      case (state)
        UNLOCKED: begin
          if (adc_valid) begin
            last_codes = adc_data;
            state = LEAD_IN;
          end
        end
        LEAD_IN: begin
          next_error = adc_valid;
          state = PHASE0;
        end
        PHASE0: begin
          logic rise;
          if (adc_valid) begin
            last_codes = adc_data;
          end else begin
            next_error = 1'b1;
          end
          period_codes = last_codes;
          period_echo = echo_valid;
          period_echo_sample = echo_sample;

          // Ramp checker, counts land one cycle after the comparison
          rise = test_pattern_en && !ramp_enabled;
          ramp_enabled = test_pattern_en;
          pending_mismatch = '0;
          if (!test_pattern_en) begin
            ramp_ref_valid = 1'b0;
          end else if (rise) begin
            expect_fail = '0;
            for (int c = 0; c < NUM_CHANNELS; c++) begin
              expect_errors[c] = 0;
            end
            ramp_ref_valid = adc_valid;
            if (adc_valid) begin
              ramp_ref = adc_data;
            end
          end else if (adc_valid) begin
            for (int c = 0; c < NUM_CHANNELS; c++) begin
              pending_mismatch[c] = ramp_ref_valid && adc_data[c] != ramp_ref[c] + 1'b1;
            end
            ramp_ref = adc_data;
            ramp_ref_valid = 1'b1;
          end
          state = PHASE1;
        end
        default: begin
          next_error = adc_valid;
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            if (pending_mismatch[c]) begin
              expect_fail[c] = 1'b1;
              if (expect_errors[c] < 65535) begin
                expect_errors[c]++;
              end
            end
            if (period_echo) begin
              expect_sample[c] = period_echo_sample[c];
            end else begin
              expect_sample[c] = convert(period_codes[c], lane_offset[c], dead_mask[c]);
              dead_samples += int'(dead_mask[c]);
              saturated_high += int'(!dead_mask[c] &&
                                     int'(period_codes[c]) - 2048 - int'(lane_offset[c]) > 2047);
              saturated_low += int'(!dead_mask[c] &&
                                    int'(period_codes[c]) - 2048 - int'(lane_offset[c]) < -2048);
            end
          end
          pending_mismatch = '0;
          echo_samples += int'(period_echo);
          expect_period = period;
          next_valid = 1'b1;
          period = period + 1'b1;
          state = PHASE0;
        end
      endcase
      expect_valid = next_valid;
      expect_error = next_error;
    end
  end

  // ADC LANE BFM
  // Drives one strobe per period on the phase the testbench expects, with optional errors.
  logic expect_tick_next;
  int unsigned miss_percent;
  int unsigned early_percent;
  int unsigned echo_percent;
  logic ramp_mode;
  logic [ADC_W-1:0] ramp_code[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] ramp_fault_lanes;  // lanes that break the ramp now and then
  logic [NUM_CHANNELS-1:0] ramp_stuck_lanes;  // lanes that never count
  logic [NUM_CHANNELS-1:0] ramp_skip_lanes;  // lanes that skip a code now and then
  logic [NUM_CHANNELS-1:0] ramp_repeat_lanes;  // lanes that repeat a code now and then

  task automatic next_codes();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (ramp_mode) begin
        ramp_code[c] = ramp_code[c] + 1'b1;
        if (ramp_skip_lanes[c] && $urandom % 40 == 0) begin
          ramp_code[c] = ramp_code[c] + 1'b1;
        end else if (ramp_repeat_lanes[c] && $urandom % 40 == 0) begin
          ramp_code[c] = ramp_code[c] - 1'b1;
        end
        if (ramp_stuck_lanes[c]) begin
          adc_data[c] <= '0;
        end else if (ramp_fault_lanes[c] && $urandom % 50 == 0) begin
          adc_data[c] <= ramp_code[c] ^ 12'h040;
        end else begin
          adc_data[c] <= ramp_code[c];
        end
      end else begin
        case ($urandom % 6)
          0: adc_data[c] <= '0;
          1: adc_data[c] <= '1;
          default: adc_data[c] <= ADC_W'($urandom);
        endcase
      end
    end
  endtask

  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      // The model state after this edge tells which phase the next cycle has.
      #1;
      adc_valid  <= 1'b0;
      echo_valid <= 1'b0;
      if (state == PHASE0 || state == UNLOCKED && $urandom % 3 == 0) begin
        if ($urandom % 100 >= miss_percent) begin
          adc_valid <= 1'b1;
        end
        next_codes();
      end else if ((state == PHASE1 || state == LEAD_IN) && $urandom % 100 < early_percent) begin
        adc_valid <= 1'b1;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          adc_data[c] <= ADC_W'($urandom);
        end
      end
      if ($urandom % 100 < echo_percent) begin
        echo_valid <= 1'b1;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          echo_sample[c] <= SAMPLE_W'($urandom);
        end
      end
      if ($urandom % 40 == 0) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          case ($urandom % 5)
            0: lane_offset[c] <= SAMPLE_W'(2047);
            1: lane_offset[c] <= SAMPLE_W'(-2048);
            default: lane_offset[c] <= SAMPLE_W'($urandom);
          endcase
        end
        dead_mask <= NUM_CHANNELS'({$urandom, $urandom, $urandom, $urandom}) &
            NUM_CHANNELS'({$urandom, $urandom, $urandom, $urandom});
      end
    end
  endtask

  // STIMULUS
  initial begin
    failures = 0;
    samples_checked = 0;
    strobe_errors_seen = 0;
    saturated_low = 0;
    saturated_high = 0;
    echo_samples = 0;
    dead_samples = 0;
    miss_percent = 0;
    early_percent = 0;
    echo_percent = 0;
    ramp_mode = 1'b0;
    ramp_fault_lanes = '0;
    ramp_stuck_lanes = '0;
    ramp_skip_lanes = '0;
    ramp_repeat_lanes = '0;
    adc_valid = 1'b0;
    adc_data = '{default: '0};
    lane_offset = '{default: '0};
    dead_mask = '0;
    test_pattern_en = 1'b0;
    echo_valid = 1'b0;
    echo_sample = '{default: '0};
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Clean strobes, offsets and dead lanes
    run_cycles(600);

    // Strobe errors and echo injection
    miss_percent  = 4;
    early_percent = 4;
    echo_percent  = 5;
    run_cycles(3000);
    miss_percent = 0;
    early_percent = 0;
    echo_percent = 0;

    // Ramp pattern with faulty lanes, then a clear by a new rise
    ramp_mode = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ramp_code[c] = ADC_W'($urandom);
    end
    ramp_fault_lanes = NUM_CHANNELS'(16'h0a05);
    run_cycles(20);
    test_pattern_en <= 1'b1;
    run_cycles(1500);
    miss_percent = 2;
    run_cycles(400);
    miss_percent = 0;
    test_pattern_en <= 1'b0;
    run_cycles(30);
    test_pattern_en <= 1'b1;
    run_cycles(600);
    test_pattern_en <= 1'b0;
    run_cycles(1);
    test_pattern_en <= 1'b1;
    run_cycles(300);

    // Error count saturation on one stuck lane
    ramp_fault_lanes = '0;
    ramp_stuck_lanes = NUM_CHANNELS'(1);
    run_cycles(2 * SATURATE_PERIODS);
    if (ramp_errors[0] != 16'hFFFF) begin
      fail("the stuck lane's count did not saturate");
    end
    ramp_stuck_lanes = '0;

    // Skipped and repeated codes, enable edges in both phases, reset in mid-check
    ramp_skip_lanes = NUM_CHANNELS'(16'h0012);
    ramp_repeat_lanes = NUM_CHANNELS'(16'h0300);
    for (int edge_phase = 0; edge_phase < 4; edge_phase++) begin
      run_cycles(300 + edge_phase);
      test_pattern_en <= 1'b0;
      run_cycles(2 + edge_phase % 2);
      test_pattern_en <= 1'b1;
    end
    run_cycles(400);
    if (ramp_fail[1] != 1'b1 || ramp_fail[8] != 1'b1 || ramp_fail[0] != 1'b0) begin
      fail("skip or repeat not reported on its lane alone");
    end
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (ramp_fail != '0 || ramp_errors[1] != 0) fail("reset did not clear the checker");
    run_cycles(800);
    ramp_skip_lanes = '0;
    ramp_repeat_lanes = '0;
    test_pattern_en <= 1'b0;

    // Reset in mid traffic, then a strobe in the first cycle after it
    ramp_mode = 1'b0;
    miss_percent = 3;
    run_cycles(101);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    adc_valid <= 1'b1;
    run_cycles(1000);

    $display("samples %0d, strobe errors %0d, echo %0d, dead %0d, saturated low %0d high %0d",
             samples_checked, strobe_errors_seen, echo_samples, dead_samples, saturated_low,
             saturated_high);
    if (failures != 0) begin
      $fatal(1, "%0d mismatches", failures);
    end
    if (strobe_errors_seen == 0 || echo_samples == 0 || dead_samples == 0 || saturated_low == 0 ||
        saturated_high == 0) begin
      $fatal(1, "a case was never exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
