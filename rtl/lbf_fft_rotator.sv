// Two-cycle complex rotator by a registered twiddle factor.
module lbf_fft_rotator
  import lbf_fft_twiddle_pkg::*;
#(
    parameter int unsigned WIDTH = 25,
    parameter bit INVERSE = 1'b0
) (
    input  logic                        clk_i,
    input  logic signed [    WIDTH-1:0] re_i,
    input  logic signed [    WIDTH-1:0] im_i,
    input  logic signed [TWIDDLE_W-1:0] cos_i,
    input  logic signed [TWIDDLE_W-1:0] sin_i,
    output logic signed [    WIDTH-1:0] re_o,
    output logic signed [    WIDTH-1:0] im_o
);

  localparam int unsigned PROD_W = WIDTH + TWIDDLE_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (TWIDDLE_FRAC - 1);

  logic signed [PROD_W-1:0] re_cos_q, im_sin_q, im_cos_q, re_sin_q;
  logic signed [SUM_W-1:0] re_sum, im_sum;

  // PRODUCTS
  always_ff @(posedge clk_i) begin
    re_cos_q <= re_i * cos_i;
    im_sin_q <= im_i * sin_i;
    im_cos_q <= im_i * cos_i;
    re_sin_q <= re_i * sin_i;
  end

  // SUMS AND ROUNDING
  if (INVERSE) begin : gen_inverse
    assign re_sum = SUM_W'(re_cos_q) - SUM_W'(im_sin_q) + HALF;
    assign im_sum = SUM_W'(im_cos_q) + SUM_W'(re_sin_q) + HALF;
  end else begin : gen_forward
    assign re_sum = SUM_W'(re_cos_q) + SUM_W'(im_sin_q) + HALF;
    assign im_sum = SUM_W'(im_cos_q) - SUM_W'(re_sin_q) + HALF;
  end

  // The stage width already holds the rotated magnitude, so the top bits carry no information.
  always_ff @(posedge clk_i) begin
    re_o <= re_sum[TWIDDLE_FRAC+:WIDTH];
    im_o <= im_sum[TWIDDLE_FRAC+:WIDTH];
  end

endmodule
