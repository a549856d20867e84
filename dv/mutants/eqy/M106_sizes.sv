// FFT delay lines at every depth of the shuffles, plain and with reset.
module lbf_fft_delay_sizes (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [1:0] plain_i[7],
    input  logic       reset_i[7],
    output logic [1:0] plain_o[7],
    output logic       reset_o[7]
);

  // DEPTHS 1 TO 64
  for (genvar d = 0; d < 7; d++) begin : gen_depth
    lbf_fft_delay #(
        .DEPTH(1 << d),
        .WIDTH(2)
    ) u_plain (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .in_i  (plain_i[d]),
        .out_o (plain_o[d])
    );

    lbf_fft_delay #(
        .DEPTH(1 << d),
        .WIDTH(1),
        .RESET(1'b1)
    ) u_reset (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .in_i  (reset_i[d]),
        .out_o (reset_o[d])
    );
  end

endmodule
