// Bit-reversed to natural bin-pair reorder ahead of the inverse FFT.
module lbf_pair_reorder
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input lbf_blk_tag_t in_tag_i,
    input lbf_cplx_pair_t in_data_i,
    output logic out_valid_o,
    output lbf_blk_tag_t out_tag_o,
    output lbf_cplx_pair_t out_data_o
);

  `include "lbf_assert.svh"

  localparam int unsigned ADDR_W = 7;
  localparam int unsigned WORD_W = $bits(lbf_cplx_pair_t);
  localparam logic [ADDR_W-1:0] LAST_CYCLE = ADDR_W'(BLOCK_LEN - 1);
  // Reads start this many cycles after the block start. At least 107 keeps every read
  // behind its own write, at most 128 keeps it ahead of the next block's write.
  localparam logic [ADDR_W-1:0] READ_LAG = ADDR_W'(118);

  function automatic logic [ADDR_W-1:0] bitrev7(logic [ADDR_W-1:0] value);
    for (int i = 0; i < ADDR_W; i++) begin
      bitrev7[i] = value[ADDR_W-1-i];
    end
  endfunction

  logic in_start;
  logic parity_q;
  logic wr_valid_q, wr_mode_q;
  logic [ADDR_W-1:0] wr_count_q;
  lbf_cplx_pair_t wr_data_q;
  logic lag_active_q;
  logic [ADDR_W-1:0] lag_q;
  logic pend_mode_q;
  lbf_blk_tag_t pend_tag_q;
  logic rd_active_q, rd_mode_q;
  logic [ADDR_W-1:0] rd_count_q;
  lbf_blk_tag_t rd_tag_q;
  logic out_pipe_valid_q;
  lbf_blk_tag_t out_pipe_tag_q;
  logic [WORD_W-1:0] rd_word;

  assign in_start = in_valid_i && in_tag_i.sop;

  // WRITE SIDE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q   <= 1'b0;
      wr_valid_q <= 1'b0;
      wr_mode_q  <= 1'b0;
      wr_count_q <= '0;
    end else begin
      wr_valid_q <= in_valid_i;
      if (in_start) begin
        parity_q   <= !parity_q;
        wr_mode_q  <= parity_q;
        wr_count_q <= '0;
      end else if (in_valid_i) begin
        wr_count_q <= wr_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wr_data_q <= in_data_i;
  end

  // READ START
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_active_q <= 1'b0;
      lag_q <= '0;
      pend_mode_q <= 1'b0;
      pend_tag_q <= '0;
    end else begin
      if (in_start) begin
        lag_active_q <= 1'b1;
        lag_q <= ADDR_W'(1);
        pend_mode_q <= parity_q;
        pend_tag_q <= in_tag_i;
      end else if (lag_active_q) begin
        lag_q <= lag_q + 1'b1;
        if (lag_q == READ_LAG - 1'b1) begin
          lag_active_q <= 1'b0;
        end
      end
    end
  end

  // READ SIDE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_mode_q <= 1'b0;
      rd_count_q <= '0;
      rd_tag_q <= '0;
    end else begin
      if (lag_active_q && lag_q == READ_LAG - 1'b1) begin
        rd_active_q <= 1'b1;
        rd_mode_q <= pend_mode_q;
        rd_count_q <= '0;
        rd_tag_q <= pend_tag_q;
      end else if (rd_active_q) begin
        rd_count_q <= rd_count_q + 1'b1;
        if (rd_count_q == LAST_CYCLE) begin
          rd_active_q <= 1'b0;
        end
      end
    end
  end

  // BUFFER
  lbf_sram_2p #(
      .DEPTH(BLOCK_LEN),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (wr_valid_q),
      .waddr_i(wr_mode_q ? bitrev7(wr_count_q) : wr_count_q),
      .wdata_i(wr_data_q),
      .re_i   (rd_active_q),
      .raddr_i(rd_mode_q ? rd_count_q : bitrev7(rd_count_q)),
      .rdata_o(rd_word)
  );

  // OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pipe_valid_q <= 1'b0;
      out_pipe_tag_q <= '0;
      out_valid_o <= 1'b0;
      out_tag_o <= '0;
    end else begin
      out_pipe_valid_q <= rd_active_q;
      out_pipe_tag_q <= rd_tag_q;
      out_pipe_tag_q.sop <= rd_active_q && rd_count_q == '0;
      out_pipe_tag_q.eop <= rd_active_q && rd_count_q == LAST_CYCLE;
      out_valid_o <= out_pipe_valid_q;
      out_tag_o <= out_pipe_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_o <= rd_word;
  end

  // ASSERTIONS
  `LBF_ASSERT(
      a_in_block_len,
      in_start |=> (in_valid_i && !in_tag_i.sop && !in_tag_i.eop) [* 126] ##1
                  (in_valid_i && in_tag_i.eop && !in_tag_i.sop))
  `LBF_ASSERT(a_in_block_start, in_valid_i && !$past(in_valid_i) |-> in_tag_i.sop)
  `LBF_ASSERT(a_in_after_eop, in_valid_i && in_tag_i.eop |=> !in_valid_i || in_tag_i.sop)
  `LBF_ASSERT(a_one_pending_read, in_start |-> !lag_active_q)
  `LBF_ASSERT(
      a_out_block_len,
      out_valid_o && out_tag_o.sop |=> (out_valid_o && !out_tag_o.sop) [* 126] ##1
                  (out_valid_o && out_tag_o.eop))
  `LBF_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `LBF_ASSERT_KNOWN_IF(a_wr_data_known, wr_valid_q, wr_data_q)

endmodule
