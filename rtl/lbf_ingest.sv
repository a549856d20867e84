// Lane ingest: strobe time base, offset removal, dead lanes and the ramp checker.
module lbf_ingest
  import lbf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input logic adc_valid_i,
    input logic [ADC_W-1:0] adc_data_i[NUM_CHANNELS],
    input logic signed [SAMPLE_W-1:0] lane_offset_i[NUM_CHANNELS],
    input logic [NUM_CHANNELS-1:0] dead_mask_i,
    input logic test_pattern_en_i,
    input logic echo_valid_i,
    input logic signed [SAMPLE_W-1:0] echo_sample_i[NUM_CHANNELS],
    output lbf_timebase_t tb_o,
    output logic tick_next_o,
    output logic sample_valid_o,
    output logic [PERIOD_W-1:0] sample_period_o,
    output logic signed [SAMPLE_W-1:0] sample_o[NUM_CHANNELS],
    output logic strobe_error_o,
    output logic [NUM_CHANNELS-1:0] ramp_fail_o,
    output logic [15:0] ramp_errors_o[NUM_CHANNELS]
);

  `include "lbf_assert.svh"

  localparam int unsigned ERROR_W = 16;
  localparam logic signed [SAMPLE_W:0] SAMPLE_MAX = (SAMPLE_W + 1)'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [SAMPLE_W:0] SAMPLE_MIN = -(SAMPLE_W + 1)'(2 ** (SAMPLE_W - 1));

  // TIME BASE
  logic locked_q;
  logic started_q;  // period 0 has begun
  logic tick_q;
  logic [PERIOD_W-1:0] period_q;
  logic strobe_error_q;
  logic accept;

  assign accept = tick_q && adc_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      started_q <= 1'b0;
      tick_q <= 1'b0;
      period_q <= '0;
      strobe_error_q <= 1'b0;
    end else begin
      if (!locked_q) begin
        locked_q <= adc_valid_i;
      end else begin
        tick_q <= !tick_q;
      end

      if (tick_q) begin
        started_q <= 1'b1;
      end

      if (locked_q && !tick_q && started_q) begin
        period_q <= period_q + 1'b1;
      end

      strobe_error_q <= locked_q && (tick_q != adc_valid_i);
    end
  end

  assign tb_o.tick = tick_q;
  assign tick_next_o = tick_q ^ locked_q;  // D of tick_q, for local copies of the tick
  assign tb_o.period = period_q;
  assign strobe_error_o = strobe_error_q;

  // LANE CAPTURE
  // The lock strobe loads the codes too, so a missing strobe in period 0 has a sample to
  // repeat.
  logic [ADC_W-1:0] code_q[NUM_CHANNELS];
  logic signed [SAMPLE_W-1:0] echo_q[NUM_CHANNELS];
  logic echo_sel_q;

  always_ff @(posedge clk_i) begin
    if (accept || (!locked_q && adc_valid_i)) begin
      code_q <= adc_data_i;
    end
    if (tick_q) begin
      echo_q <= echo_sample_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_sel_q <= 1'b0;
    end else if (tick_q) begin
      echo_sel_q <= echo_valid_i;
    end
  end

  // OFFSET, SATURATION AND DEAD LANES
  logic signed [SAMPLE_W-1:0] sample_d[NUM_CHANNELS];
  logic signed [SAMPLE_W-1:0] sample_q[NUM_CHANNELS];
  logic sample_valid_q;
  logic [PERIOD_W-1:0] sample_period_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic signed [SAMPLE_W-1:0] centered;
      logic signed [  SAMPLE_W:0] difference;
      centered   = {~code_q[c][ADC_W-1], code_q[c][ADC_W-2:0]};
      difference = (SAMPLE_W + 1)'(centered) - (SAMPLE_W + 1)'(lane_offset_i[c]);
      if (echo_sel_q) begin
        sample_d[c] = echo_q[c];
      end else if (dead_mask_i[c]) begin
        sample_d[c] = '0;
      end else if (difference > SAMPLE_MAX) begin
        sample_d[c] = SAMPLE_MAX[SAMPLE_W-1:0];
      end else if (difference < SAMPLE_MIN) begin
        sample_d[c] = SAMPLE_MIN[SAMPLE_W-1:0];
      end else begin
        sample_d[c] = difference[SAMPLE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (started_q && !tick_q) begin
      sample_q <= sample_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q  <= 1'b0;
      sample_period_q <= '0;
    end else begin
      sample_valid_q <= started_q && !tick_q;
      if (started_q && !tick_q) begin
        sample_period_q <= period_q;
      end
    end
  end

  assign sample_valid_o = sample_valid_q;
  assign sample_period_o = sample_period_q;
  assign sample_o = sample_q;

  // RAMP CHECKER
  logic ramp_en_q;  // enable seen in the previous phase-0 cycle
  logic ramp_rise;
  logic [ADC_W-1:0] ramp_ref_q[NUM_CHANNELS];
  logic ramp_ref_valid_q;
  logic [NUM_CHANNELS-1:0] mismatch_q;
  logic [NUM_CHANNELS-1:0] ramp_fail_q;
  logic [ERROR_W-1:0] ramp_errors_q[NUM_CHANNELS];

  assign ramp_rise = tick_q && test_pattern_en_i && !ramp_en_q;

  always_ff @(posedge clk_i) begin
    if (test_pattern_en_i && accept) begin
      ramp_ref_q <= adc_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_en_q <= 1'b0;
      ramp_ref_valid_q <= 1'b0;
      mismatch_q <= '0;
    end else if (tick_q) begin
      ramp_en_q <= test_pattern_en_i;
      if (!test_pattern_en_i) begin
        ramp_ref_valid_q <= 1'b0;
      end else if (accept) begin
        ramp_ref_valid_q <= 1'b1;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        mismatch_q[c] <= test_pattern_en_i && ramp_ref_valid_q && accept &&
            (adc_data_i[c] != ramp_ref_q[c] + 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_fail_q   <= '0;
      ramp_errors_q <= '{default: '0};
    end else if (ramp_rise) begin
      ramp_fail_q   <= '0;
      ramp_errors_q <= '{default: '0};
    end else if (!tick_q) begin
      ramp_fail_q <= ramp_fail_q | mismatch_q;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (mismatch_q[c] && ramp_errors_q[c] != '1) begin
          ramp_errors_q[c] <= ramp_errors_q[c] + 1'b1;
        end
      end
    end
  end

  assign ramp_fail_o   = ramp_fail_q;
  assign ramp_errors_o = ramp_errors_q;

  // ASSERTIONS
  `LBF_ASSERT(a_tick_alternates, tick_q |=> !tick_q)
  `LBF_ASSERT(a_locked_ticks, (locked_q && !tick_q && started_q) |=> tick_q)
  `LBF_ASSERT(a_sample_on_tick, sample_valid_q |-> tick_q)
  `LBF_ASSERT(a_sample_period, sample_valid_q |-> (sample_period_q == period_q - 1'b1))
  `LBF_ASSERT(a_mismatch_counted, $rose(ramp_fail_q[0]) |-> $past(mismatch_q[0]))
  `LBF_ASSERT_KNOWN(a_tick_known, tick_q)

endmodule
