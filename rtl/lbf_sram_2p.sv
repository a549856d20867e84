// Two-port RAM wrapper: one write port, one read port with one cycle of read latency.
`ifdef LBF_SG13G2_MACROS
`define LBF_SRAM_2P_CELL(cell) \
  cell u_cell ( \
      .A_CLK      (clk_i), \
      .A_MEN      (we_i), \
      .A_WEN      (we_i), \
      .A_REN      (1'b0), \
      .A_ADDR     (cell_waddr), \
      .A_DIN      (cell_wdata), \
      .A_DLY      (1'b1), \
      .A_DOUT     (), \
      .A_BM       ({CELL_W{1'b1}}), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR({CELL_ADDR_W{1'b0}}), \
      .A_BIST_DIN ({CELL_W{1'b0}}), \
      .A_BIST_BM  ({CELL_W{1'b0}}), \
      .B_CLK      (clk_i), \
      .B_MEN      (re_i), \
      .B_WEN      (1'b0), \
      .B_REN      (re_i), \
      .B_ADDR     (cell_raddr), \
      .B_DIN      ({CELL_W{1'b0}}), \
      .B_DLY      (1'b1), \
      .B_DOUT     (cell_rdata), \
      .B_BM       ({CELL_W{1'b1}}), \
      .B_BIST_CLK (1'b0), \
      .B_BIST_EN  (1'b0), \
      .B_BIST_MEN (1'b0), \
      .B_BIST_WEN (1'b0), \
      .B_BIST_REN (1'b0), \
      .B_BIST_ADDR({CELL_ADDR_W{1'b0}}), \
      .B_BIST_DIN ({CELL_W{1'b0}}), \
      .B_BIST_BM  ({CELL_W{1'b0}}) \
  );

// The 64-row two-port macros have neither byte masks nor BIST ports.
`define LBF_SRAM_2P_CELL_NO_BIST(cell) \
  cell u_cell ( \
      .A_CLK (clk_i), \
      .A_MEN (we_i), \
      .A_WEN (we_i), \
      .A_REN (1'b0), \
      .A_ADDR(cell_waddr), \
      .A_DIN (cell_wdata), \
      .A_DLY (1'b1), \
      .A_DOUT(), \
      .B_CLK (clk_i), \
      .B_MEN (re_i), \
      .B_WEN (1'b0), \
      .B_REN (re_i), \
      .B_ADDR(cell_raddr), \
      .B_DIN ({CELL_W{1'b0}}), \
      .B_DLY (1'b1), \
      .B_DOUT(cell_rdata) \
  );
`endif

module lbf_sram_2p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "lbf_assert.svh"

`ifdef LBF_SG13G2_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : gen_macros
`ifdef LBF_SG13G2_MACROS
    // MACRO TILING
    // A two-port RAM of at most 64 words takes one row of 64-row macros, a deeper one one row
    // of 256-row macros. Wide arrays place 32-bit macros side by side. A 256-row array finishes
    // with the narrowest macro that holds the remaining bits. A 64-row array takes the fewest
    // 32-bit macros that hold its bits and then swaps as many of them for 22-bit macros as its
    // width allows, which gives the least area for that number of macros.
    localparam int unsigned CELL_DEPTH = DEPTH <= 64 ? 64 : 256;
    localparam int unsigned CELL_ADDR_W = $clog2(CELL_DEPTH);
    localparam int unsigned NUM_PIECES = (WIDTH + 31) / 32;
    localparam int unsigned SPARE_W = NUM_PIECES * 32 - WIDTH;
    localparam int unsigned REST_W = WIDTH % 32;
    localparam int unsigned NUM_NARROW = CELL_DEPTH == 64 ? SPARE_W / (32 - 22) : REST_W == 0 ? 0 : 1;
    localparam int unsigned NARROW_W = CELL_DEPTH == 64 ? 22 : REST_W <= 8 ? 8 : REST_W <= 16 ? 16 : 32;
    localparam int unsigned NUM_WIDE = NUM_PIECES - NUM_NARROW;
    localparam int unsigned PADDED_W = NUM_WIDE * 32 + NUM_NARROW * NARROW_W;

    // A deeper RAM would need stacked macros, which this wrapper does not build.
    if (DEPTH > CELL_DEPTH) begin : gen_depth_check
      $error("lbf_sram_2p maps at most %0d words to macros, not %0d", CELL_DEPTH, DEPTH);
    end

    logic [PADDED_W-1:0] wdata;
    logic [PADDED_W-1:0] rdata;
    logic [CELL_ADDR_W-1:0] cell_waddr;
    logic [CELL_ADDR_W-1:0] cell_raddr;

    assign wdata = PADDED_W'(wdata_i);
    assign rdata_o = rdata[WIDTH-1:0];

    // A RAM shallower than the macro uses its low rows.
    assign cell_waddr = CELL_ADDR_W'(waddr_i);
    assign cell_raddr = CELL_ADDR_W'(raddr_i);

    for (genvar p = 0; p < NUM_PIECES; p++) begin : gen_piece
      localparam int unsigned CELL_W = p < NUM_WIDE ? 32 : NARROW_W;
      localparam int unsigned OFFSET = p < NUM_WIDE ? p * 32 : NUM_WIDE * 32 + (p - NUM_WIDE) * NARROW_W;
      logic [CELL_W-1:0] cell_wdata;
      logic [CELL_W-1:0] cell_rdata;

      assign cell_wdata = wdata[OFFSET+:CELL_W];
      assign rdata[OFFSET+:CELL_W] = cell_rdata;

      if (CELL_W == 8) begin : gen_256x8
        `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_256x8_c2_bm_bist)
      end else if (CELL_W == 16) begin : gen_256x16
        `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_256x16_c2_bm_bist)
      end else if (CELL_W == 22) begin : gen_64x22
        `LBF_SRAM_2P_CELL_NO_BIST(RM_IHPSG13_2P_64x22_c2)
      end else if (CELL_DEPTH == 64) begin : gen_64x32
        `LBF_SRAM_2P_CELL_NO_BIST(RM_IHPSG13_2P_64x32_c2)
      end else begin : gen_256x32
        `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_256x32_c2_bm_bist)
      end
    end
`endif
  end else begin : gen_array
    // BEHAVIORAL ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

  // ASSERTIONS
  // The wrapper has no reset, so these hold in every cycle from the second clock edge on. In
  // simulation a block reset that starts low has no falling edge and reaches the flops that
  // drive the ports only at the first edge. A read and a write of one row in the same cycle
  // is undefined on the macros, while the behavioral array returns old data. The write data
  // are checked by the unit that writes them, because only that unit knows which of its
  // words have been computed.
  `LBF_ASSERT(a_no_same_row, ##1 we_i && re_i |-> waddr_i != raddr_i, clk_i, 1'b1)
  `LBF_ASSERT_KNOWN(a_we_known, we_i, clk_i, 1'b1)
  `LBF_ASSERT_KNOWN(a_re_known, re_i, clk_i, 1'b1)
  `LBF_ASSERT_KNOWN_IF(a_waddr_known, we_i, waddr_i, clk_i, 1'b1)
  `LBF_ASSERT_KNOWN_IF(a_raddr_known, re_i, raddr_i, clk_i, 1'b1)

endmodule

`ifdef LBF_SG13G2_MACROS
`undef LBF_SRAM_2P_CELL
`undef LBF_SRAM_2P_CELL_NO_BIST
`endif
