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
    output logic sample_valid_o,
    output logic [PERIOD_W-1:0] sample_period_o,
    output logic signed [SAMPLE_W-1:0] sample_o[NUM_CHANNELS],
    output logic strobe_error_o,
    output logic [NUM_CHANNELS-1:0] ramp_fail_o,
    output logic [15:0] ramp_errors_o[NUM_CHANNELS]
);

  // PLACEHOLDER
  assign tb_o = '0;
  assign sample_valid_o = '0;
  assign sample_period_o = '0;
  assign sample_o = '{default: '0};
  assign strobe_error_o = '0;
  assign ramp_fail_o = '0;
  assign ramp_errors_o = '{default: '0};

endmodule
