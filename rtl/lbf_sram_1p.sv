// Single-port RAM wrapper with one cycle of read latency.
`ifdef LBF_SG13G2_MACROS
`define LBF_SRAM_1P_CELL(cell) \
  cell u_cell ( \
      .A_CLK      (clk_i), \
      .A_MEN      (req_i), \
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

  `include "lbf_assert.svh"

`ifdef LBF_SG13G2_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : gen_macros
`ifdef LBF_SG13G2_MACROS
    // MACRO TILING
    // A single-port RAM takes one row of the shallowest macros that hold its words, 64, 256
    // or 1,024 rows. Wide arrays place 64-bit macros side by side and finish with the
    // narrowest macro of that depth that holds the remaining bits, which is also the smallest.
    // The 64-row macro comes only 64 bits wide.
    localparam int unsigned CELL_DEPTH = DEPTH <= 64 ? 64 : DEPTH <= 256 ? 256 : 1024;
    localparam int unsigned CELL_ADDR_W = $clog2(CELL_DEPTH);
    localparam int unsigned NUM_WIDE = WIDTH / 64;
    localparam int unsigned REST_W = WIDTH % 64;
    localparam int unsigned NUM_PIECES = NUM_WIDE + (REST_W == 0 ? 0 : 1);
    localparam int unsigned REST_CELL_W = CELL_DEPTH == 64 ? 64 : REST_W <= 8 ? 8 : REST_W <= 16 ? 16 :
        REST_W <= 32 ? 32 : CELL_DEPTH == 256 && REST_W <= 48 ? 48 : 64;
    localparam int unsigned PADDED_W = NUM_WIDE * 64 + (REST_W == 0 ? 0 : REST_CELL_W);

    // A deeper RAM would need stacked macros, which this wrapper does not build.
    if (DEPTH > 1024) begin : gen_depth_check
      $error("lbf_sram_1p maps at most 1024 words to macros, not %0d", DEPTH);
    end

    logic [PADDED_W-1:0] wdata;
    logic [PADDED_W-1:0] rdata;

    assign wdata   = PADDED_W'(wdata_i);
    assign rdata_o = rdata[WIDTH-1:0];

    for (genvar p = 0; p < NUM_PIECES; p++) begin : gen_piece
      localparam int unsigned CELL_W = p < NUM_WIDE ? 64 : REST_CELL_W;
      logic [CELL_ADDR_W-1:0] cell_addr;
      logic [CELL_W-1:0] cell_wdata;
      logic [CELL_W-1:0] cell_rdata;

      assign cell_addr = CELL_ADDR_W'(addr_i);
      assign cell_wdata = wdata[p*64+:CELL_W];
      assign rdata[p*64+:CELL_W] = cell_rdata;

      if (CELL_DEPTH == 256) begin : gen_256
        if (CELL_W == 8) begin : gen_256x8
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_256x8_c3_bm_bist)
        end else if (CELL_W == 16) begin : gen_256x16
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_256x16_c2_bm_bist)
        end else if (CELL_W == 32) begin : gen_256x32
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_256x32_c2_bm_bist)
        end else if (CELL_W == 48) begin : gen_256x48
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_256x48_c2_bm_bist)
        end else begin : gen_256x64
          `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_256x64_c2_bm_bist)
        end
      end else if (CELL_DEPTH == 64) begin : gen_64x64
        `LBF_SRAM_1P_CELL(RM_IHPSG13_1P_64x64_c2_bm_bist)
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

  // ASSERTIONS
  // The wrapper has no reset, so these hold in every cycle from the second clock edge on. In
  // simulation a block reset that starts low has no falling edge and reaches the flops that
  // drive the ports only at the first edge. The write data are checked by the unit that
  // writes them, because only that unit knows which of its words have been computed.
  `LBF_ASSERT_KNOWN(a_req_known, req_i, clk_i, 1'b1)
  `LBF_ASSERT_KNOWN_IF(a_we_known, req_i, we_i, clk_i, 1'b1)
  `LBF_ASSERT_KNOWN_IF(a_addr_known, req_i, addr_i, clk_i, 1'b1)

endmodule

`ifdef LBF_SG13G2_MACROS
`undef LBF_SRAM_1P_CELL
`endif
