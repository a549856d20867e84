// Two-port RAM wrappers at every size the design instantiates, read by the mutant proofs.
module lbf_sram_2p_sets (
    input  logic         clk_i,
    input  logic [  5:0] we_i,
    input  logic [  5:0] re_i,
    input  logic [  9:0] waddr_i[6],
    input  logic [  9:0] raddr_i[6],
    input  logic [127:0] wdata_i[6],
    output logic [127:0] rdata_o[6]
);

  // DEPTH AND WIDTH OF EACH INSTANCE
  localparam int unsigned DEPTHS[6] = '{128, 128, 256, 256, 256, 34};
  localparam int unsigned WIDTHS[6] = '{128, 96, 48, 66, 96, 113};

  for (genvar k = 0; k < 6; k++) begin : gen_ram
    localparam int unsigned ADDR_W = $clog2(DEPTHS[k]);
    logic [WIDTHS[k]-1:0] rdata;

    lbf_sram_2p #(
        .DEPTH(DEPTHS[k]),
        .WIDTH(WIDTHS[k])
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (we_i[k]),
        .waddr_i(waddr_i[k][ADDR_W-1:0]),
        .wdata_i(wdata_i[k][WIDTHS[k]-1:0]),
        .re_i   (re_i[k]),
        .raddr_i(raddr_i[k][ADDR_W-1:0]),
        .rdata_o(rdata)
    );

    assign rdata_o[k] = 128'(rdata);
  end

endmodule
