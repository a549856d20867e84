// Single-port RAM wrapper with one cycle of read latency.
`ifdef LBF_SG13G2_MACROS
`define LBF_SRAM_1P_CELL(cell) \
  cell u_cell ( \
      .A_CLK      (clk_i), \
      .A_MEN      (cell_req), \
      .A_WEN      (we_i), \
      .A_REN      (!we_i), \
      .A_ADDR     (cell_addr), \
      .A_DIN      (cell_wdata), \
      .A_DLY      (1'b1), \
      .A_DOUT     (cell_rdata), \
      .A_BM       ({CELL_W{1'b1}}), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR({CELL_ADDR_W{1'b0}}), \
      .A_BIST_DIN ({CELL_W{1'b0}}), \
      .A_BIST_BM  ({CELL_W{1'b0}}) \
  );
`endif

module lbf_sram_1p #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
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
    // Deep arrays stack macros of 1,024 rows. Wide arrays place 64-bit macros side by side
    // and finish with the narrowest macro that holds the remaining bits.
    localparam int unsigned CELL_DEPTH = DEPTH <= 256 ? 256 : DEPTH <= 512 ? 512 : 1024;
    localparam int unsigned CELL_ADDR_W = $clog2(CELL_DEPTH);
    localparam int unsigned NUM_STACKED = (DEPTH + CELL_DEPTH - 1) / CELL_DEPTH;
    localparam int unsigned NUM_WIDE = WIDTH / 64;
    localparam int unsigned REST_W = WIDTH % 64;
    localparam int unsigned REST_CELL_W =
        REST_W == 0 ? 0 : REST_W <= 8 ? 8 : REST_W <= 16 ? 16 : REST_W <= 32 ? 32 : 64;
    localparam int unsigned NUM_PIECES = NUM_WIDE + (REST_W == 0 ? 0 : 1);
    localparam int unsigned PADDED_W = NUM_WIDE * 64 + REST_CELL_W;
    localparam int unsigned STACK_W = NUM_STACKED > 1 ? $clog2(NUM_STACKED) : 1;

    logic [PADDED_W-1:0] wdata;
    logic [PADDED_W-1:0] rdata[NUM_STACKED];
    logic [STACK_W-1:0] stack_sel;
    logic [STACK_W-1:0] read_sel_q;

    assign wdata = PADDED_W'(wdata_i);

    if (NUM_STACKED > 1) begin : gen_stack_sel
      assign stack_sel = STACK_W'(addr_i >> CELL_ADDR_W);
    end else begin : gen_single
      assign stack_sel = '0;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_sel_q <= stack_sel;
      end
    end

    assign rdata_o = rdata[read_sel_q][WIDTH-1:0];

    for (genvar s = 0; s < NUM_STACKED; s++) begin : gen_stack
      logic cell_req;

      assign cell_req = req_i && stack_sel == STACK_W'(s);

      for (genvar p = 0; p < NUM_PIECES; p++) begin : gen_piece
        localparam int unsigned CELL_W = p < NUM_WIDE ? 64 : REST_CELL_W;
        logic [CELL_ADDR_W-1:0] cell_addr;
        logic [CELL_W-1:0] cell_wdata;
        logic [CELL_W-1:0] cell_rdata;

        assign cell_addr = CELL_ADDR_W'(addr_i);
        assign cell_wdata = wdata[p*64+:CELL_W];
        assign rdata[s][p*64+:CELL_W] = cell_rdata;


        if (CELL_DEPTH == 256 && CELL_W == 8) begin : gen_256x8
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_256x8_c3_bm_bist)
        end else if (CELL_DEPTH == 256 && CELL_W == 16) begin : gen_256x16
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_256x16_c2_bm_bist)
        end else if (CELL_DEPTH == 256 && CELL_W == 32) begin : gen_256x32
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_256x32_c2_bm_bist)
        end else if (CELL_DEPTH == 256) begin : gen_256x64
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_256x64_c2_bm_bist)
        end else if (CELL_DEPTH == 512 && CELL_W == 8) begin : gen_512x8
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_512x8_c3_bm_bist)
        end else if (CELL_DEPTH == 512 && CELL_W == 16) begin : gen_512x16
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_512x16_c2_bm_bist)
        end else if (CELL_DEPTH == 512 && CELL_W == 32) begin : gen_512x32
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_512x32_c2_bm_bist)
        end else if (CELL_DEPTH == 512) begin : gen_512x64
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_512x64_c2_bm_bist)
        end else if (CELL_W == 8) begin : gen_1024x8
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_1024x8_c2_bm_bist)
        end else if (CELL_W == 16) begin : gen_1024x16
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_1024x16_c2_bm_bist)
        end else if (CELL_W == 32) begin : gen_1024x32
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_1024x32_c2_bm_bist)
        end else begin : gen_1024x64
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_1024x64_c2_bm_bist)
        end

      end
    end
`endif
  end else begin : gen_array
    // BEHAVIORAL ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

endmodule

`ifdef LBF_SG13G2_MACROS
`undef LBF_SRAM_1P_CELL
`endif
