// Fixed delay line of registers for the FFT shuffles and their block starts.
module lbf_fft_delay #(
    parameter int unsigned DEPTH = 1,
    parameter int unsigned WIDTH = 1,
    parameter bit RESET = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] in_i,
    output logic [WIDTH-1:0] out_o
);

  logic [WIDTH-1:0] line_q[DEPTH];

  // SHIFT
  if (RESET) begin : gen_reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q <= '{default: '0};
      end else begin
        line_q[0] <= in_i;
        for (int i = 1; i < DEPTH; i++) begin
          line_q[i] <= line_q[i-1];
        end
      end
    end
  end else begin : gen_plain
    always_ff @(posedge clk_i) begin
      line_q[0] <= in_i;
      for (int i = 1; i < DEPTH; i++) begin
        line_q[i] <= line_q[i-1];
      end
    end
  end

  assign out_o = line_q[DEPTH-1];

endmodule
