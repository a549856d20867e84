// Framer input side: beam pairing, half buffers and the block slots of the forward FFT.
module lbf_ols_input
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic [NUM_SLOTS-1:0] slot_valid_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic [CAS_K_W-1:0] grid_delay_i,
    input logic bf_valid_i,
    input lbf_tag_t bf_tag_i,
    input logic [NUM_BEAMS-1:0][SUM_W-1:0] bf_sum_i,
    output logic fft_valid_o,
    output lbf_blk_tag_t fft_tag_o,
    output lbf_cplx_pair_t fft_data_o
);

  `include "lbf_assert.svh"

  localparam int unsigned NUM_HALVES = 5;
  localparam int unsigned HALF_W = 3;
  localparam int unsigned ADDR_W = $clog2(BLOCK_LEN);
  localparam int unsigned WORD_W = 2 * $bits(lbf_cplx_t);
  localparam int unsigned COUNT_W = ADDR_W + 1;  // stream A cycles, then stream B
  localparam int unsigned HALF_COUNT_W = NSAMP_W - ADDR_W;
  // Block j is decided in the tick cycle two periods before S_j, because the start, the RAM
  // read and the output register take the four cycles up to S_j.
  localparam logic [PERIOD_W-1:0] START_OFFSET = PERIOD_W'(L_MAX + BLOCK_LEN + SLOT_LEAD - 2);

  function automatic logic [HALF_W-1:0] next_half(logic [HALF_W-1:0] half);
    return (half == HALF_W'(NUM_HALVES - 1)) ? '0 : half + 1'b1;
  endfunction

  function automatic logic [HALF_W-1:0] prev_half(logic [HALF_W-1:0] half);
    return (half == '0) ? HALF_W'(NUM_HALVES - 1) : half - 1'b1;
  endfunction

  // INPUT REGISTER
  logic in_valid_q;
  logic [SLOT_W-1:0] in_slot_q;
  logic [INDEX_W-1:0] in_index_q;
  logic in_first_q;
  logic [WORD_W-1:0] in_word_q;  // {stream B, stream A}

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= bf_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bf_valid_i) begin
      in_slot_q  <= bf_tag_i.slot;
      in_index_q <= bf_tag_i.index;
      in_first_q <= bf_tag_i.first;
      in_word_q  <= {bf_sum_i[3], bf_sum_i[2], bf_sum_i[1], bf_sum_i[0]};
    end
  end

  // HALF ALLOCATION
  // Halves of all lines take the five buffers in turn, so a slot only keeps the buffer of
  // the second half of its next block.
  logic [HALF_W-1:0] wr_half_q;
  logic [HALF_W-1:0] wr_half;
  logic new_half;
  logic [HALF_W-1:0] next_read_half_q[NUM_SLOTS];

  assign new_half = (in_index_q[ADDR_W-1:0] == '0);
  assign wr_half  = new_half ? next_half(wr_half_q) : wr_half_q;

  // BLOCK SLOTS
  logic [NUM_SLOTS-1:0] slot_match;
  logic [BLOCK_INDEX_W-1:0] slot_block[NUM_SLOTS];
  logic start_q;
  logic [SLOT_W-1:0] start_slot_q;
  logic [BLOCK_INDEX_W-1:0] start_block_q;
  logic [SLOT_W-1:0] start_slot;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic [PERIOD_W-1:0] delta;
      delta = tb_i.period - desc_i[s].fire_period - START_OFFSET - PERIOD_W'(grid_delay_i);
      slot_block[s] = delta[ADDR_W+BLOCK_INDEX_W-1:ADDR_W];
      slot_match[s] = slot_valid_i[s] && tb_i.tick && (delta[ADDR_W-1:0] == '0) &&
          (delta[PERIOD_W-1:ADDR_W] < (PERIOD_W - ADDR_W)'(desc_i[s].num_blocks));
    end
    start_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot_match[s]) start_slot = SLOT_W'(s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_half_q        <= HALF_W'(NUM_HALVES - 1);
      next_read_half_q <= '{default: '0};
      start_q          <= 1'b0;
      start_slot_q     <= '0;
      start_block_q    <= '0;
    end else begin
      if (in_valid_q) begin
        wr_half_q <= wr_half;
        if (in_first_q) next_read_half_q[in_slot_q] <= wr_half;
      end
      start_q <= |slot_match;
      if (|slot_match) begin
        start_slot_q  <= start_slot;
        start_block_q <= slot_block[start_slot];
      end
      if (start_q) begin
        next_read_half_q[start_slot_q] <= next_half(next_read_half_q[start_slot_q]);
      end
    end
  end

  // BLOCK READER
  lbf_desc_t start_desc;
  logic [HALF_COUNT_W-1:0] num_halves;
  logic active_q;
  logic [COUNT_W-1:0] count_q;
  lbf_blk_tag_t tag_q;
  logic [HALF_W-1:0] lo_half_q, hi_half_q;
  logic lo_used_q, hi_used_q;

  assign start_desc = desc_i[start_slot_q];

  logic unused_fields;
  assign unused_fields = ^{bf_tag_i.last, in_index_q, start_desc};
  assign num_halves = HALF_COUNT_W'(start_desc.entry.num_samples >> ADDR_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      count_q   <= '0;
      tag_q     <= '0;
      lo_half_q <= '0;
      hi_half_q <= '0;
      lo_used_q <= 1'b0;
      hi_used_q <= 1'b0;
    end else begin
      if (start_q) begin
        active_q <= 1'b1;
        count_q <= '0;
        tag_q.slot <= start_slot_q;
        tag_q.block <= start_block_q;
        tag_q.first_block <= (start_block_q == '0);
        tag_q.last_block <= (start_block_q == start_desc.num_blocks - 1'b1);
        hi_half_q <= next_read_half_q[start_slot_q];
        lo_half_q <= prev_half(next_read_half_q[start_slot_q]);
        hi_used_q <= (HALF_COUNT_W'(start_block_q) < num_halves);
        lo_used_q <= (start_block_q != '0) && (HALF_COUNT_W'(start_block_q) <= num_halves);
      end else if (active_q) begin
        count_q <= count_q + 1'b1;
        if (count_q == '1) active_q <= 1'b0;
      end
    end
  end

  // HALF BUFFERS
  // Buffers 0 and 2 share a RAM, and so do 1 and 3. A block reads two adjacent buffers,
  // which never share one, and the 256-word RAMs hold two halves each.
  localparam int unsigned NUM_RAMS = 3;

  function automatic logic [1:0] ram_of(logic [HALF_W-1:0] half);
    unique case (half)
      3'd0, 3'd2: return 2'd0;
      3'd1, 3'd3: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  function automatic logic row_of(logic [HALF_W-1:0] half);
    return (half == 3'd2) || (half == 3'd3);
  endfunction

  logic [WORD_W-1:0] ram_rdata[NUM_RAMS];

  for (genvar r = 0; r < NUM_RAMS; r++) begin : gen_ram
    logic write, read_lo, read_hi;
    logic [ADDR_W:0] raddr;
    assign write   = in_valid_q && (ram_of(wr_half) == 2'(r));
    assign read_lo = active_q && lo_used_q && (ram_of(lo_half_q) == 2'(r));
    assign read_hi = active_q && hi_used_q && (ram_of(hi_half_q) == 2'(r));
    assign raddr   = {row_of(read_lo ? lo_half_q : hi_half_q), count_q[ADDR_W-1:0]};

    lbf_sram_2p #(
        .DEPTH(2 * BLOCK_LEN),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (write),
        .waddr_i({row_of(wr_half), in_index_q[ADDR_W-1:0]}),
        .wdata_i(in_word_q),
        .re_i   (read_lo || read_hi),
        .raddr_i(raddr),
        .rdata_o(ram_rdata[r])
    );

    `LBF_ASSERT(a_one_read, !(read_lo && read_hi))
`ifdef FORMAL
    always_comb begin
      if (rst_ni) assert (!(read_lo && read_hi));
    end
`endif
  end

  // OUTPUT REGISTER
  logic rd_valid_q;
  lbf_blk_tag_t rd_tag_q;
  logic [HALF_W-1:0] rd_lo_half_q, rd_hi_half_q;
  logic rd_lo_used_q, rd_hi_used_q;
  logic [WORD_W-1:0] lo_word, hi_word;
  lbf_cplx_t lo_sample, hi_sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= 1'b0;
      rd_tag_q     <= '0;
      rd_lo_half_q <= '0;
      rd_hi_half_q <= '0;
      rd_lo_used_q <= 1'b0;
      rd_hi_used_q <= 1'b0;
      fft_valid_o  <= 1'b0;
      fft_tag_o    <= '0;
      fft_data_o   <= '0;
    end else begin
      rd_valid_q <= active_q;
      rd_tag_q <= tag_q;
      rd_tag_q.stream <= count_q[ADDR_W];
      rd_tag_q.sop <= (count_q[ADDR_W-1:0] == '0);
      rd_tag_q.eop <= (count_q[ADDR_W-1:0] == '1);
      rd_lo_half_q <= lo_half_q;
      rd_hi_half_q <= hi_half_q;
      rd_lo_used_q <= lo_used_q;
      rd_hi_used_q <= hi_used_q;
      fft_valid_o <= rd_valid_q;
      if (rd_valid_q) begin
        fft_tag_o <= rd_tag_q;
        fft_data_o[0] <= rd_lo_used_q ? lo_sample : '0;
        fft_data_o[1] <= rd_hi_used_q ? hi_sample : '0;
      end
    end
  end

  assign lo_word   = ram_rdata[ram_of(rd_lo_half_q)];
  assign hi_word   = ram_rdata[ram_of(rd_hi_half_q)];
  assign lo_sample = rd_tag_q.stream ? lo_word[WORD_W-1:WORD_W/2] : lo_word[WORD_W/2-1:0];
  assign hi_sample = rd_tag_q.stream ? hi_word[WORD_W-1:WORD_W/2] : hi_word[WORD_W/2-1:0];

  // ASSERTIONS
  `LBF_ASSERT(a_one_block_slot, $onehot0(slot_match))
  `LBF_ASSERT(a_no_block_overlap, start_q |-> !active_q || count_q == '1)
  `LBF_ASSERT(a_input_on_tick, bf_valid_i |-> tb_i.tick)
  `LBF_ASSERT(a_block_length, fft_valid_o && fft_tag_o.sop |-> fft_valid_o [* 128])
  `LBF_ASSERT(a_sop_after_block, fft_valid_o && !fft_tag_o.eop |=> fft_valid_o && !fft_tag_o.sop)
  `LBF_ASSERT(
      a_no_read_write_clash,
      in_valid_q && active_q |-> !((lo_used_q && wr_half == lo_half_q || hi_used_q && wr_half == hi_half_q) && in_index_q[ADDR_W-1:0] == count_q[ADDR_W-1:0]))
  `LBF_ASSERT_KNOWN(a_fft_valid_known, fft_valid_o)
  `LBF_ASSERT_KNOWN_IF(a_in_word_known, in_valid_q, in_word_q)

`ifdef FORMAL
  // FORMAL PROPERTIES
  always_comb begin
    if (rst_ni) begin
      assert ((slot_match & (slot_match - 1'b1)) == '0);
      if (start_q) assert (!active_q || count_q == '1);
      if (bf_valid_i) assert (tb_i.tick);
      if (in_valid_q && active_q) begin
        assert (!((lo_used_q && wr_half == lo_half_q || hi_used_q && wr_half == hi_half_q) &&
                  in_index_q[ADDR_W-1:0] == count_q[ADDR_W-1:0]));
      end
    end
  end
`endif

  // COVER POINTS
  `LBF_COVER(c_tail_flush, start_q && HALF_COUNT_W'(start_block_q) > num_halves)
  `LBF_COVER(c_block_after_line, start_q && in_valid_q && in_first_q)

endmodule
