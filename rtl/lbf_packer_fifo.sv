// Output FIFO of the packer with write-pointer rollback and a registered AXI4-Stream stage.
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
    output logic stage_empty_o,

    output logic [AXIS_W-1:0] m_axis_tdata_o,
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic m_axis_tlast_o,
    output logic m_axis_tuser_o
);

  `include "lbf_assert.svh"

  localparam int unsigned ADDR_W = PTR_W - 1;

  logic [PTR_W-1:0] wptr_q, rptr_q, count;
  logic re;
  logic [WORD_W-1:0] rdata;

  // OUTPUT STAGE
  // The RAM read register holds the beat behind the one in the bus register, so the ports
  // are flop outputs and the sink ready only enables flops and the RAM read.
  logic prefetch_q;  // RAM read register holds a beat
  logic tvalid_q;
  logic [AXIS_W-1:0] tdata_q;
  logic tlast_q, tuser_q;
  logic move;

  assign move = prefetch_q && (!tvalid_q || m_axis_tready_i);

  // POINTERS
  assign count = wptr_q - rptr_q;
  assign empty_o = (count == '0);
  assign full_o = (count == PTR_W'(FIFO_DEPTH));
  assign count_o = count;
  assign wptr_o = wptr_q;
  assign rptr_o = rptr_q;
  assign stage_empty_o = !prefetch_q && !tvalid_q;

  assign re = !empty_o && (!prefetch_q || move) && !hold_read_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q     <= '0;
      rptr_q     <= '0;
      prefetch_q <= 1'b0;
      tvalid_q   <= 1'b0;
      tlast_q    <= 1'b0;
      tuser_q    <= 1'b0;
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
        prefetch_q <= 1'b1;
      end else if (move) begin
        prefetch_q <= 1'b0;
      end
      if (move) begin
        tvalid_q <= 1'b1;
        tlast_q  <= rdata[AXIS_W];
        tuser_q  <= rdata[AXIS_W+1];
      end else if (m_axis_tready_i) begin
        tvalid_q <= 1'b0;
        tlast_q  <= 1'b0;
        tuser_q  <= 1'b0;
      end
    end
  end

  // Beat data is not reset, because tvalid_q marks it.
  always_ff @(posedge clk_i) begin
    if (move) begin
      tdata_q <= rdata[AXIS_W-1:0];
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
  assign m_axis_tdata_o  = tdata_q;
  assign m_axis_tlast_o  = tlast_q;
  assign m_axis_tuser_o  = tuser_q;

  // ASSERTIONS
  `LBF_ASSERT(a_no_overflow, we_i |-> !full_o)
  `LBF_ASSERT(a_no_underflow, re |-> !empty_o)
  `LBF_ASSERT(a_write_or_rollback, !(we_i && rollback_i))
  `LBF_ASSERT(a_count_range, count <= PTR_W'(FIFO_DEPTH))
  `LBF_ASSERT(a_rollback_range, rollback_i |-> (rollback_ptr_i - rptr_q) <= count)
  `LBF_ASSERT(a_prefetch_held, prefetch_q && !move |=> prefetch_q && $stable(rdata))
  `LBF_ASSERT(a_tvalid_held, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o)
  `LBF_ASSERT(a_tdata_stable, m_axis_tvalid_o && !m_axis_tready_i |=> $stable
                              ({m_axis_tdata_o, m_axis_tlast_o, m_axis_tuser_o}))
  `LBF_ASSERT(a_flags_with_tvalid, !m_axis_tvalid_o |-> !m_axis_tlast_o && !m_axis_tuser_o)
  `LBF_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o)
  `LBF_ASSERT_KNOWN_IF(a_wdata_known, we_i, wdata_i)

`ifdef FORMAL
  // FORMAL PROPERTIES
  logic past_valid_q = 1'b0;
  logic past_stall_q;
  logic past_prefetch_q;
  logic [WORD_W-1:0] past_beat_q;
  logic [WORD_W-1:0] past_rdata_q;

  always_ff @(posedge clk_i) begin
    past_valid_q    <= rst_ni;
    past_stall_q    <= m_axis_tvalid_o && !m_axis_tready_i;
    past_prefetch_q <= prefetch_q && !move;
    past_beat_q     <= {m_axis_tuser_o, m_axis_tlast_o, m_axis_tdata_o};
    past_rdata_q    <= rdata;
  end

  always_comb begin
    if (rst_ni) begin
      assert (count <= PTR_W'(FIFO_DEPTH));
      if (re) assert (!empty_o);
      if (!m_axis_tvalid_o) assert (!m_axis_tlast_o && !m_axis_tuser_o);
      if (past_valid_q && past_stall_q) begin
        assert (m_axis_tvalid_o && {m_axis_tuser_o, m_axis_tlast_o, m_axis_tdata_o} == past_beat_q);
      end
      if (past_valid_q && past_prefetch_q) assert (prefetch_q && rdata == past_rdata_q);
    end
  end
`endif
  `LBF_ASSERT_KNOWN_IF(a_tdata_known, m_axis_tvalid_o, {m_axis_tdata_o, m_axis_tlast_o})

endmodule
