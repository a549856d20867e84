// Framer output side: kept half, time-order reorder, discard and beam unpacking.
module lbf_ols_output
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic ifft_valid_i,
    input lbf_blk_tag_t ifft_tag_i,
    input lbf_cplx_pair_t ifft_data_i,
    output logic rf_valid_o,
    output lbf_tag_t rf_tag_o,
    output logic [NUM_BEAMS-1:0][RF_W-1:0] rf_beam_o
);

  `include "lbf_assert.svh"

  localparam int unsigned ADDR_W = $clog2(BLOCK_LEN);
  localparam int unsigned WORD_W = $bits(lbf_cplx_t);
  localparam int unsigned SPAN_W = NSAMP_W + 2;  // signed sample position, 128 j + r - D

  function automatic logic [ADDR_W-1:0] bitrev(logic [ADDR_W-1:0] value);
    for (int b = 0; b < ADDR_W; b++) bitrev[b] = value[ADDR_W-1-b];
  endfunction

  // REORDER WRITE
  logic [ADDR_W-1:0] pos_q;
  logic [ADDR_W-1:0] pos;
  logic bank_q;
  logic write_a, write_b;
  logic [ADDR_W:0] waddr;

  assign pos = ifft_tag_i.sop ? '0 : pos_q;
  assign waddr = {bank_q, bitrev(pos)};
  assign write_a = ifft_valid_i && !ifft_tag_i.stream;
  assign write_b = ifft_valid_i && ifft_tag_i.stream;

  // A block is read out once stream B has landed, because each output carries all beams.
  logic pending_q;
  logic pending_bank_q;
  logic [SLOT_W-1:0] pending_slot_q;
  logic [BLOCK_INDEX_W-1:0] pending_block_q;
  logic block_done;

  assign block_done = write_b && ifft_tag_i.eop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q           <= '0;
      bank_q          <= 1'b0;
      pending_q       <= 1'b0;
      pending_bank_q  <= 1'b0;
      pending_slot_q  <= '0;
      pending_block_q <= '0;
    end else begin
      if (ifft_valid_i) pos_q <= pos + 1'b1;
      if (block_done) begin
        bank_q          <= !bank_q;
        pending_q       <= 1'b1;
        pending_bank_q  <= bank_q;
        pending_slot_q  <= ifft_tag_i.slot;
        pending_block_q <= ifft_tag_i.block;
      end else if (tb_i.tick) begin
        pending_q <= 1'b0;
      end
    end
  end

  // READ ENGINE
  logic active_q;
  logic [ADDR_W-1:0] r_q;
  logic rd_bank_q;
  logic [SLOT_W-1:0] rd_slot_q;
  logic signed [SPAN_W-1:0] base_q;
  logic [NSAMP_W-1:0] count_q;
  logic start;
  lbf_desc_t pending_desc;
  logic signed [SPAN_W-1:0] start_base;

  assign start = pending_q && tb_i.tick;
  assign pending_desc = desc_i[pending_slot_q];
  assign start_base = $signed(
      {2'b00, pending_block_q, ADDR_W'(0)}
  ) - $signed(
      SPAN_W'(pending_desc.entry.discard)
  );

  logic unused_inputs;
  assign unused_inputs = ^{tb_i.period, ifft_tag_i.first_block, ifft_tag_i.last_block,
                           ifft_data_i[0], pending_desc};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      r_q       <= '0;
      rd_bank_q <= 1'b0;
      rd_slot_q <= '0;
      base_q    <= '0;
      count_q   <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        r_q <= 7'd1;
        rd_bank_q <= pending_bank_q;
        rd_slot_q <= pending_slot_q;
        base_q <= start_base;
        count_q <= pending_desc.entry.num_samples;
      end else if (active_q && tb_i.tick) begin
        r_q <= r_q + 1'b1;
        if (r_q == '1) active_q <= 1'b0;
      end
    end
  end

  // The first read goes out in the start cycle itself, with the pending block's values.
  logic read;
  logic [ADDR_W:0] raddr;
  logic signed [SPAN_W-1:0] read_pos;
  logic [NSAMP_W-1:0] read_count;
  logic [SLOT_W-1:0] read_slot;

  assign read = start || (active_q && tb_i.tick);
  assign raddr = start ? {pending_bank_q, ADDR_W'(0)} : {rd_bank_q, r_q};
  assign read_pos = start ? start_base : base_q + $signed(SPAN_W'(r_q));
  assign read_count = start ? pending_desc.entry.num_samples : count_q;
  assign read_slot = start ? pending_slot_q : rd_slot_q;

  // REORDER BUFFERS
  logic [WORD_W-1:0] rdata_a, rdata_b;

  lbf_sram_2p #(
      .DEPTH(2 * BLOCK_LEN),
      .WIDTH(WORD_W)
  ) u_ram_a (
      .clk_i  (clk_i),
      .we_i   (write_a),
      .waddr_i(waddr),
      .wdata_i(ifft_data_i[1]),
      .re_i   (read),
      .raddr_i(raddr),
      .rdata_o(rdata_a)
  );

  lbf_sram_2p #(
      .DEPTH(2 * BLOCK_LEN),
      .WIDTH(WORD_W)
  ) u_ram_b (
      .clk_i  (clk_i),
      .we_i   (write_b),
      .waddr_i(waddr),
      .wdata_i(ifft_data_i[1]),
      .re_i   (read),
      .raddr_i(raddr),
      .rdata_o(rdata_b)
  );

  // DISCARD AND UNPACK
  logic keep_q;
  lbf_tag_t keep_tag_q;
  lbf_cplx_t sample_a, sample_b;

  assign sample_a = rdata_a;
  assign sample_b = rdata_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_q     <= 1'b0;
      keep_tag_q <= '0;
      rf_valid_o <= 1'b0;
      rf_tag_o   <= '0;
      rf_beam_o  <= '0;
    end else begin
      keep_q <= read && (read_pos >= 0) && (read_pos < $signed({2'b00, read_count}));
      if (read) begin
        keep_tag_q.slot  <= read_slot;
        keep_tag_q.index <= INDEX_W'(read_pos);
        keep_tag_q.first <= (read_pos == 0);
        keep_tag_q.last  <= (read_pos == $signed({2'b00, read_count}) - 1);
      end
      rf_valid_o <= keep_q;
      if (keep_q) begin
        rf_tag_o     <= keep_tag_q;
        rf_beam_o[0] <= sample_a.re;
        rf_beam_o[1] <= sample_a.im;
        rf_beam_o[2] <= sample_b.re;
        rf_beam_o[3] <= sample_b.im;
      end
    end
  end

  // ASSERTIONS
  `LBF_ASSERT(a_block_not_lost, block_done |-> !pending_q)
  `LBF_ASSERT(a_no_read_overlap, start |-> !active_q)
  `LBF_ASSERT(a_pairs_alternate, write_b && ifft_tag_i.sop |-> $past(write_a && ifft_tag_i.eop))
  `LBF_ASSERT(a_rf_on_tick, rf_valid_o |-> tb_i.tick)
  `LBF_ASSERT(a_rf_first_index, rf_valid_o && rf_tag_o.first |-> rf_tag_o.index == '0)
  `LBF_ASSERT(a_rf_in_order,
              rf_valid_o && !rf_tag_o.last |-> ##2 rf_valid_o && rf_tag_o.slot == $past
              (rf_tag_o.slot, 2) && rf_tag_o.index == $past(rf_tag_o.index, 2) + 1'b1)
  `LBF_ASSERT_KNOWN(a_rf_valid_known, rf_valid_o)
  `LBF_ASSERT_KNOWN_IF(a_ifft_data_known, ifft_valid_i, ifft_data_i[1])

`ifdef FORMAL
  // FORMAL PROPERTIES
  always_comb begin
    if (rst_ni) begin
      if (block_done) assert (!pending_q);
      if (start) assert (!active_q);
      if (rf_valid_o) assert (tb_i.tick);
      if (rf_valid_o && rf_tag_o.first) assert (rf_tag_o.index == '0);
    end
  end
`endif

endmodule
