// Output FIFO of the packer with write-pointer rollback and the AXI4-Stream beat register.
module lbf_packer_fifo
  import lbf_pkg::*;
#(
    localparam int unsigned PTR_W  = $clog2(FIFO_DEPTH) + 1,
    localparam int unsigned WORD_W = AXIS_W + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic we_i,
    input logic [WORD_W-1:0] wdata_i,  // {tuser, tlast, tdata}
    input logic rollback_i,
    input logic [PTR_W-1:0] rollback_ptr_i,
    input logic hold_read_i,

    output logic [PTR_W-1:0] wptr_o,
    output logic [PTR_W-1:0] rptr_o,
    output logic [PTR_W-1:0] count_o,
    output logic empty_o,
    output logic full_o,

    output logic [AXIS_W-1:0] m_axis_tdata_o,
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic m_axis_tlast_o,
    output logic m_axis_tuser_o
);

  `include "lbf_assert.svh"

  localparam int unsigned ADDR_W = PTR_W - 1;

  logic [PTR_W-1:0] wptr_q, rptr_q, count;
  logic tvalid_q;
  logic re;
  logic [WORD_W-1:0] rdata;

  // POINTERS
  assign count = wptr_q - rptr_q;
  assign empty_o = (count == '0);
  assign full_o = (count == PTR_W'(FIFO_DEPTH));
  assign count_o = count;
  assign wptr_o = wptr_q;
  assign rptr_o = rptr_q;

  // The RAM read register is the bus register, so a beat leaves the FIFO only when the bus
  // can take it next cycle.
  assign re = !empty_o && (!tvalid_q || m_axis_tready_i) && !hold_read_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q   <= '0;
      rptr_q   <= '0;
      tvalid_q <= 1'b0;
    end else begin
      if (rollback_i) begin
        wptr_q <= rollback_ptr_i;
      end else if (we_i) begin
        wptr_q <= wptr_q + 1'b1;
      end
      if (re) begin
        rptr_q <= rptr_q + 1'b1;
      end
      if (re) begin
        tvalid_q <= 1'b1;
      end else if (m_axis_tready_i) begin
        tvalid_q <= 1'b0;
      end
    end
  end

  // STORAGE
  lbf_sram_2p #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(wptr_q[ADDR_W-1:0]),
      .wdata_i(wdata_i),
      .re_i   (re),
      .raddr_i(rptr_q[ADDR_W-1:0]),
      .rdata_o(rdata)
  );

  // BUS
  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o  = rdata[AXIS_W-1:0];
  assign m_axis_tlast_o  = tvalid_q && rdata[AXIS_W];
  assign m_axis_tuser_o  = tvalid_q && rdata[AXIS_W+1];

  // ASSERTIONS
  `LBF_ASSERT(a_no_overflow, we_i |-> !full_o)
  `LBF_ASSERT(a_no_underflow, re |-> !empty_o)
  `LBF_ASSERT(a_write_or_rollback, !(we_i && rollback_i))
  `LBF_ASSERT(a_count_range, count <= PTR_W'(FIFO_DEPTH))
  `LBF_ASSERT(a_rollback_range, rollback_i |-> (rollback_ptr_i - rptr_q) <= count)
  `LBF_ASSERT(a_tvalid_held, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o)
  `LBF_ASSERT(a_tdata_stable, m_axis_tvalid_o && !m_axis_tready_i |=> $stable
                              ({m_axis_tdata_o, m_axis_tlast_o, m_axis_tuser_o}))
  `LBF_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o)
  `LBF_ASSERT_KNOWN(a_tdata_known, m_axis_tvalid_o ? {m_axis_tdata_o, m_axis_tlast_o} : '0)

endmodule
