// Two-port RAM wrapper: one write port, one read port with one cycle of read latency.
`ifdef LBF_SG13G2_MACROS
`define LBF_SRAM_2P_CELL(cell) \
  cell u_cell ( \
      .A_CLK      (clk_i), \
      .A_MEN      (cell_we), \
      .A_WEN      (cell_we), \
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
      .B_MEN      (cell_re), \
      .B_WEN      (1'b0), \
      .B_REN      (cell_re), \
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

`ifdef LBF_SG13G2_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : gen_macros
`ifdef LBF_SG13G2_MACROS
    // MACRO TILING
    // Deep arrays stack macros of 1,024 rows. Wide arrays place 32-bit macros side by side
    // and finish with the narrowest macro that holds the remaining bits. The 1,024-row
    // macros start at 16 bits.
    localparam int unsigned CELL_DEPTH = DEPTH <= 256 ? 256 : DEPTH <= 512 ? 512 : 1024;
    localparam int unsigned CELL_ADDR_W = $clog2(CELL_DEPTH);
    localparam int unsigned NUM_STACKED = (DEPTH + CELL_DEPTH - 1) / CELL_DEPTH;
    localparam int unsigned NUM_WIDE = WIDTH / 32;
    localparam int unsigned REST_W = WIDTH % 32;
    localparam int unsigned NARROW_W = CELL_DEPTH == 1024 ? 16 : 8;
    localparam int unsigned REST_CELL_W =
        REST_W == 0 ? 0 : REST_W <= NARROW_W ? NARROW_W : REST_W <= 16 ? 16 : 32;
    localparam int unsigned NUM_PIECES = NUM_WIDE + (REST_W == 0 ? 0 : 1);
    localparam int unsigned PADDED_W = NUM_WIDE * 32 + REST_CELL_W;
    localparam int unsigned STACK_W = NUM_STACKED > 1 ? $clog2(NUM_STACKED) : 1;

    logic [PADDED_W-1:0] wdata;
    logic [PADDED_W-1:0] rdata[NUM_STACKED];
    logic [STACK_W-1:0] write_sel;
    logic [STACK_W-1:0] read_sel;
    logic [STACK_W-1:0] read_sel_q;
    logic [CELL_ADDR_W-1:0] cell_waddr;
    logic [CELL_ADDR_W-1:0] cell_raddr;

    assign wdata = PADDED_W'(wdata_i);

    // A RAM shallower than the smallest macro uses its low rows.
    assign cell_waddr = CELL_ADDR_W'(waddr_i);
    assign cell_raddr = CELL_ADDR_W'(raddr_i);

    if (NUM_STACKED > 1) begin : gen_stack_sel
      assign write_sel = STACK_W'(waddr_i >> CELL_ADDR_W);
      assign read_sel  = STACK_W'(raddr_i >> CELL_ADDR_W);
    end else begin : gen_single
      assign write_sel = '0;
      assign read_sel  = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_sel_q <= read_sel;
      end
    end

    assign rdata_o = rdata[read_sel_q][WIDTH-1:0];

    for (genvar s = 0; s < NUM_STACKED; s++) begin : gen_stack
      logic cell_we;
      logic cell_re;

      assign cell_we = we_i && write_sel == STACK_W'(s);
      assign cell_re = re_i && read_sel == STACK_W'(s);

      for (genvar p = 0; p < NUM_PIECES; p++) begin : gen_piece
        localparam int unsigned CELL_W = p < NUM_WIDE ? 32 : REST_CELL_W;
        logic [CELL_W-1:0] cell_wdata;
        logic [CELL_W-1:0] cell_rdata;

        assign cell_wdata = wdata[p*32+:CELL_W];
        assign rdata[s][p*32+:CELL_W] = cell_rdata;

        if (CELL_DEPTH == 256 && CELL_W == 8) begin : gen_256x8
          `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_256x8_c2_bm_bist)
        end else if (CELL_DEPTH == 256 && CELL_W == 16) begin : gen_256x16
          `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_256x16_c2_bm_bist)
        end else if (CELL_DEPTH == 256) begin : gen_256x32
          `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_256x32_c2_bm_bist)
        end else if (CELL_DEPTH == 512 && CELL_W == 8) begin : gen_512x8
          `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_512x8_c2_bm_bist)
        end else if (CELL_DEPTH == 512 && CELL_W == 16) begin : gen_512x16
          `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_512x16_c2_bm_bist)
        end else if (CELL_DEPTH == 512) begin : gen_512x32
          `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_512x32_c2_bm_bist)
        end else if (CELL_W == 16) begin : gen_1024x16
          `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_1024x16_c2_bm_bist)
        end else begin : gen_1024x32
          `LBF_SRAM_2P_CELL(RM_IHPSG13_2P_1024x32_c2_bm_bist)
        end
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

endmodule

`ifdef LBF_SG13G2_MACROS
`undef LBF_SRAM_2P_CELL
`endif
