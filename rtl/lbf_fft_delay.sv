// Fixed delay line of the FFT shuffles, in registers when short and in a two-port RAM when deep.
module lbf_fft_delay #(
    parameter int unsigned DEPTH = 1,
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] in_i,
    output logic [WIDTH-1:0] out_o
);

  `include "lbf_assert.svh"

  localparam int unsigned SHIFT_MAX = 8;  // deepest line kept as a shift register
  localparam int unsigned MACRO_ROWS = 64;

  if (DEPTH <= SHIFT_MAX) begin : gen_shift
    // SHIFT REGISTER
    logic [WIDTH-1:0] line_q[DEPTH];

    always_ff @(posedge clk_i) begin
      line_q[0] <= in_i;
      for (int i = 1; i < DEPTH; i++) begin
        line_q[i] <= line_q[i-1];
      end
    end

    assign out_o = line_q[DEPTH-1];
  end else begin : gen_ram
    // A line of 32 to 64 words takes a 64-row RAM, which the wrapper builds from macros. Half a
    // row of macros is still smaller than 32 rows of flops with their write enables and read
    // multiplexer. A shorter line stays in the flop array of the wrapper.
    localparam bit MACRO_SIZED = DEPTH >= MACRO_ROWS / 2 && DEPTH <= MACRO_ROWS;
    localparam int unsigned ROWS = MACRO_SIZED ? MACRO_ROWS : DEPTH;
    localparam int unsigned PTR_W = $clog2(DEPTH);
    localparam int unsigned ADDR_W = $clog2(ROWS);

    logic [PTR_W-1:0] write_ptr_q;
    logic [PTR_W-1:0] read_ptr;

    // ROTATING ADDRESSES
    // The word written in cycle t is read in cycle t + DEPTH - 1 and leaves the registered RAM
    // output in cycle t + DEPTH. The read row is taken as one ahead of the write row, rather
    // than from a second counter, so that the two never meet, not even before the first reset.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
      end else begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
    end

    assign read_ptr = write_ptr_q + 1'b1;

    // STORAGE
    lbf_sram_2p #(
        .DEPTH(ROWS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (1'b1),
        .waddr_i(ADDR_W'(write_ptr_q)),
        .wdata_i(in_i),
        .re_i   (1'b1),
        .raddr_i(ADDR_W'(read_ptr)),
        .rdata_o(out_o)
    );

    // The pointer wraps by overflow.
    if (DEPTH != (1 << PTR_W)) begin : gen_depth_error
      $error("lbf_fft_delay: a RAM line must be a power of two deep, not %0d", DEPTH);
    end

    `LBF_ASSERT(a_rows_apart, read_ptr != write_ptr_q)
    `LBF_ASSERT(a_write_ptr_step, 1'b1 |=> write_ptr_q == $past(write_ptr_q) + 1'b1)
    `LBF_ASSERT_KNOWN(a_write_ptr_known, write_ptr_q)
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // One input word at a time is followed through the line, to avoid a DEPTH-deep $past.
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0] probe_wait_q;  // edges until the probed word leaves, 0 when idle
  logic [  WIDTH-1:0] probe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_wait_q <= '0;
      probe_q <= '0;
    end else begin
      if (probe_wait_q == '0) begin
        probe_wait_q <= COUNT_W'(DEPTH);
        probe_q <= in_i;
      end else begin
        probe_wait_q <= probe_wait_q - 1'b1;
      end
    end
  end

  `LBF_ASSERT(a_delayed_input, probe_wait_q == COUNT_W'(1) |-> out_o == probe_q)
`endif

endmodule
