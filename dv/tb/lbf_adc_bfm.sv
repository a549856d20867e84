// ADC lane: file samples or the ramp test pattern, valid with the common strobe.
module lbf_adc_bfm
  import lbf_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input  logic             clk_i,
    input  logic             strobe_i,
    input  logic [ADC_W-1:0] code_i,         // file sample of this period
    input  logic             ramp_load_i,
    input  logic [ADC_W-1:0] ramp_start_i,
    input  logic             ramp_en_i,
    input  logic             ramp_error_i,   // one wrong sample at this strobe
    input  logic             ramp_skip_i,    // leave out one code at this strobe
    input  logic             ramp_repeat_i,  // send the previous code again at this strobe
    input  logic [ADC_W-1:0] stuck_mask_i,   // bits held at stuck_value_i
    input  logic [ADC_W-1:0] stuck_value_i,
    output logic [ADC_W-1:0] data_o
);

  // RAMP COUNTER
  // The counter holds the code of the next strobe. A skip sends the code after it and a
  // repeat sends the one before it, and the ramp carries on from the code sent.
  logic [ADC_W-1:0] ramp_q;
  logic [ADC_W-1:0] ramp_code;
  logic [ADC_W-1:0] ramp_step;

  always_comb begin
    ramp_step = ADC_W'(1);
    ramp_code = ramp_q;
    if (ramp_skip_i) begin
      ramp_step = ADC_W'(2);
      ramp_code = ramp_q + ADC_W'(1);
    end else if (ramp_repeat_i) begin
      ramp_step = '0;
      ramp_code = ramp_q - ADC_W'(1);
    end else if (ramp_error_i) begin
      ramp_code = ramp_q + ADC_W'(1);
    end
  end

  always @(posedge clk_i) begin
    if (ramp_load_i) ramp_q <= ramp_start_i + ADC_W'(CHANNEL);
    else if (strobe_i) ramp_q <= ramp_q + ramp_step;
  end

  // LANE OUTPUT
  assign data_o = !ramp_en_i ? code_i : (ramp_code & ~stuck_mask_i) | (stuck_value_i & stuck_mask_i);

endmodule
