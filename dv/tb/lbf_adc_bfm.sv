// ADC lane: file samples or the ramp test pattern, valid with the common strobe.
module lbf_adc_bfm
  import lbf_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input  logic             clk_i,
    input  logic             strobe_i,
    input  logic [ADC_W-1:0] code_i,     // file sample of this period
    input  logic             ramp_load_i,
    input  logic [ADC_W-1:0] ramp_start_i,
    input  logic             ramp_en_i,
    input  logic             ramp_error_i,  // one wrong sample at this strobe
    output logic [ADC_W-1:0] data_o
);

  logic [ADC_W-1:0] ramp_q;

  always @(posedge clk_i) begin
    if (ramp_load_i) ramp_q <= ramp_start_i + ADC_W'(CHANNEL);
    else if (strobe_i) ramp_q <= ramp_q + ADC_W'(1);
  end

  assign data_o = !ramp_en_i ? code_i : ramp_error_i ? ramp_q + ADC_W'(1) : ramp_q;

endmodule
