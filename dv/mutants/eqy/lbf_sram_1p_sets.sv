// Single-port RAM wrappers at every size the design instantiates, read by the mutant proofs.
module lbf_sram_1p_sets (
    input  logic         clk_i,
    input  logic [  3:0] req_i,
    input  logic [  3:0] we_i,
    input  logic [  9:0] addr_i [4],
    input  logic [127:0] wdata_i[4],
    output logic [127:0] rdata_o[4]
);

  // DEPTH AND WIDTH OF EACH INSTANCE
  localparam int unsigned DEPTHS[4] = '{1024, 1024, 1024, 256};
  localparam int unsigned WIDTHS[4] = '{128, 32, 64, 48};

  for (genvar k = 0; k < 4; k++) begin : gen_ram
    localparam int unsigned ADDR_W = $clog2(DEPTHS[k]);
    logic [WIDTHS[k]-1:0] rdata;

    lbf_sram_1p #(
        .DEPTH(DEPTHS[k]),
        .WIDTH(WIDTHS[k])
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req_i[k]),
        .we_i   (we_i[k]),
        .addr_i (addr_i[k][ADDR_W-1:0]),
        .wdata_i(wdata_i[k][WIDTHS[k]-1:0]),
        .rdata_o(rdata)
    );

    assign rdata_o[k] = 128'(rdata);
  end

endmodule
