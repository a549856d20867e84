// FFT delay lines at every depth that the shuffles keep as shift registers.
module lbf_fft_delay_sizes (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [1:0] plain_i[4],
    output logic [1:0] plain_o[4]
);

  // DEPTHS 1 TO 8
  for (genvar d = 0; d < 4; d++) begin : gen_depth
    lbf_fft_delay #(
        .DEPTH(1 << d),
        .WIDTH(2)
    ) u_plain (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .in_i  (plain_i[d]),
        .out_o (plain_o[d])
    );
  end

endmodule
