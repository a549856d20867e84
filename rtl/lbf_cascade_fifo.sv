// Partner FIFO of the cascade in a two-port RAM, with the oldest word readable in every cycle.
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
  logic [PTR_W-1:0] rptr_next;
  logic read_en;
  logic bypass;
  logic bypass_q;
  logic [WIDTH-1:0] bypass_data_q;
  logic [WIDTH-1:0] ram_rdata;

  // POINTERS
  assign count = wptr_q - rptr_q;
  assign full_o = (count == PTR_W'(DEPTH));
  assign head_valid_o = (count != '0);
  assign count_o = count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
      rptr_q <= '0;
      bypass_q <= 1'b0;
    end else if (clear_i) begin
      wptr_q <= '0;
      rptr_q <= '0;
      bypass_q <= 1'b0;
    end else begin
      if (push_i) wptr_q <= wptr_q + 1'b1;
      if (pop_i) rptr_q <= rptr_q + 1'b1;
      bypass_q <= bypass;
    end
  end

  // READ AHEAD
  // The word at the next read pointer is read in every cycle, so the head is in the RAM's
  // read register one cycle later. A word pushed into an empty FIFO cannot be read in the
  // cycle it is written, so it takes the bypass register instead and the read is skipped,
  // which also keeps the two ports off one word.
  assign rptr_next = clear_i ? '0 : rptr_q + PTR_W'(pop_i);
  assign read_en = (wptr_q != rptr_next);
  assign bypass = push_i && !read_en;

  always_ff @(posedge clk_i) begin
    if (bypass) bypass_data_q <= push_data_i;
  end

  // STORAGE
  lbf_sram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(wptr_q[ADDR_W-1:0]),
      .wdata_i(push_data_i),
      .re_i   (read_en),
      .raddr_i(rptr_next[ADDR_W-1:0]),
      .rdata_o(ram_rdata)
  );

  assign head_data_o = bypass_q ? bypass_data_q : ram_rdata;

  // ASSERTIONS
  `LBF_ASSERT(a_no_overflow, push_i |-> !full_o)
  `LBF_ASSERT(a_no_underflow, pop_i |-> head_valid_o)
  `LBF_ASSERT(a_count_range, count <= PTR_W'(DEPTH))
  `LBF_ASSERT(a_no_access_in_clear, clear_i |-> !push_i && !pop_i)
  `LBF_ASSERT(a_ports_apart, push_i && read_en |-> wptr_q[ADDR_W-1:0] != rptr_next[ADDR_W-1:0])
  `LBF_ASSERT(a_bypass_has_word, bypass_q |-> head_valid_o)
  `LBF_ASSERT_KNOWN(a_head_valid_known, head_valid_o)
  `LBF_ASSERT_KNOWN_IF(a_push_data_known, push_i, push_data_i)

`ifdef FORMAL
  // FORMAL PROPERTIES
  always_comb begin
    if (rst_ni) begin
      assert (count <= PTR_W'(DEPTH));
      if (bypass_q) assert (head_valid_o);
      if (push_i && read_en) assert (wptr_q[ADDR_W-1:0] != rptr_next[ADDR_W-1:0]);
    end
  end
`endif

endmodule
