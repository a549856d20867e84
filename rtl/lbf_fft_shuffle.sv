// Delay-switch-delay shuffle that exchanges the FFT lane with one bit of the cycle count.
module lbf_fft_shuffle #(
    parameter int unsigned DEPTH = 1,
    parameter int unsigned WIDTH = 50  // one complex word, {im, re}
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             swap_i,     // count bit of the lane 0 word at the input
    input  logic [WIDTH-1:0] in_i  [2],
    output logic [WIDTH-1:0] out_o [2]
);

  `include "lbf_assert.svh"

  logic [WIDTH-1:0] lower_delayed;
  logic [WIDTH-1:0] upper_switched;

  // LANE 1 DELAY
  lbf_fft_delay #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_lower_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (in_i[1]),
      .out_o (lower_delayed)
  );

  // SWITCH
  assign upper_switched = swap_i ? lower_delayed : in_i[0];
  assign out_o[1] = swap_i ? in_i[0] : lower_delayed;

  // LANE 0 DELAY
  lbf_fft_delay #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_upper_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (upper_switched),
      .out_o (out_o[0])
  );

  // ASSERTIONS
  `LBF_ASSERT_KNOWN(a_swap_known, swap_i)

endmodule
