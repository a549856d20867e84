// Partner FIFO of the cascade, in flops, with the oldest word readable in every cycle.
module lbf_cascade_fifo #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 112,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic push_i,
    input logic [WIDTH-1:0] push_data_i,
    input logic pop_i,

    output logic head_valid_o,
    output logic [WIDTH-1:0] head_data_o,
    output logic full_o,
    output logic [PTR_W-1:0] count_o
);

  `include "lbf_assert.svh"

  localparam int unsigned ADDR_W = PTR_W - 1;

  logic [PTR_W-1:0] wptr_q, rptr_q, count;
  logic [WIDTH-1:0] mem_q[DEPTH];

  // POINTERS
  assign count = wptr_q - rptr_q;
  assign full_o = (count == PTR_W'(DEPTH));
  assign head_valid_o = (count != '0);
  assign count_o = count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
      rptr_q <= '0;
    end else if (clear_i) begin
      wptr_q <= '0;
      rptr_q <= '0;
    end else begin
      if (push_i) wptr_q <= wptr_q + 1'b1;
      if (pop_i) rptr_q <= rptr_q + 1'b1;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) mem_q[wptr_q[ADDR_W-1:0]] <= push_data_i;
  end

  assign head_data_o = mem_q[rptr_q[ADDR_W-1:0]];

  // ASSERTIONS
  `LBF_ASSERT(a_no_overflow, push_i |-> !full_o)
  `LBF_ASSERT(a_no_underflow, pop_i |-> head_valid_o)
  `LBF_ASSERT(a_count_range, count <= PTR_W'(DEPTH))
  `LBF_ASSERT(a_no_access_in_clear, clear_i |-> !push_i && !pop_i)
  `LBF_ASSERT_KNOWN(a_head_valid_known, head_valid_o)

endmodule
