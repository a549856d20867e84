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
  logic [2*WIDTH-1:0] line_in, line_out;

  // SWITCH
  assign upper_switched = swap_i ? lower_delayed : in_i[0];
  assign out_o[1] = swap_i ? in_i[0] : lower_delayed;

  // LANE DELAYS
  // Lane 1 before the switch and lane 0 after it are delayed in the same cycles, so they share
  // one line of double width and one address counter.
  assign line_in = {upper_switched, in_i[1]};
  assign lower_delayed = line_out[WIDTH-1:0];
  assign out_o[0] = line_out[2*WIDTH-1:WIDTH];

  lbf_fft_delay #(
      .DEPTH(DEPTH),
      .WIDTH(2 * WIDTH)
  ) u_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (line_in),
      .out_o (line_out)
  );

  // ASSERTIONS
  `LBF_ASSERT_KNOWN(a_swap_known, swap_i)

endmodule
