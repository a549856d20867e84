// One halfband decimation stage, with its centre delay in RAM and its odd taps in a ring.
module lbf_ddc_halfband
  import lbf_pkg::*;
  import lbf_ddc_table_pkg::*;
#(
    parameter int unsigned STAGE = 1,  // decimates when the decimation code is at least this
    parameter int unsigned IN_W = 28,
    localparam int unsigned NUM_CHANNELS = 2 * NUM_BEAMS,
    localparam int unsigned OUT_W = IN_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic tick_next_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic in_valid_i,
    input logic in_parity_i,
    input lbf_tag_t in_tag_i,
    input logic signed [IN_W-1:0] in_data_i[NUM_CHANNELS],
    output logic out_valid_o,
    output logic out_parity_o,
    output lbf_tag_t out_tag_o,
    output logic signed [OUT_W-1:0] out_data_o[NUM_CHANNELS]
);

  `include "lbf_assert.svh"

  // TICK COPY
  // The unit runs on its own copy of the tick, registered from tick_next_i, so the tick
  // net of the block drives one flop here.
  logic tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= tick_next_i;
    end
  end

  localparam int unsigned HALF = NUM_CHANNELS / 2;  // channels served per cycle
  localparam int unsigned STRIDE = 1 << (STAGE - 1);
  localparam int unsigned CENTER = (2 * HALFBAND_PAIRS - 1) * STRIDE;
  localparam int unsigned ACC_W = OUT_W + HALFBAND_SHIFT + 1;
  localparam int unsigned TAG_W = $bits(lbf_tag_t);
  localparam int unsigned WORD_W = TAG_W + HALF * IN_W;
  localparam int unsigned ROW_W = $clog2(CENTER + 1);
  localparam int unsigned DELAY_DEPTH = 2 << ROW_W;  // two rows per period, one per half
  localparam int unsigned RING_SLOTS = 2 * HALFBAND_PAIRS > 8 ? 16 : 8;
  localparam int unsigned RING_W = $clog2(RING_SLOTS);
  localparam int unsigned QUANTUM_W = 7;  // lines are a multiple of 128 samples long

  if (HALFBAND_CENTER != (1 << (HALFBAND_SHIFT - 1))) begin : gen_bad_center
    $error("the halfband centre tap must be one half");
  end

  // VALID AND LINE PARITY
  // Both follow the sample through the centre delay, one position per period.
  logic [CENTER:0] valid_q;
  logic [CENTER:0] parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (tick_q) begin
      valid_q <= {valid_q[CENTER-1:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick_q) begin
      parity_q <= {parity_q[CENTER-1:0], in_parity_i};
    end
  end

  // CENTRE DELAY
  // Each period writes channels 0 to 3 with the tag in its tick cycle and channels 4 to 7
  // in the next cycle, and reads the two halves of the sample CENTER periods older one
  // cycle ahead of their use. The read word is registered, because the macro output comes
  // late in the cycle.
  logic [ROW_W-1:0] row_q;
  logic hi_valid_q;
  lbf_tag_t hi_tag_q;
  logic [HALF-1:0][IN_W-1:0] hi_data_q;
  logic [HALF-1:0][IN_W-1:0] lo_data;
  logic delay_write;
  logic [ROW_W:0] write_addr;
  logic [ROW_W:0] read_addr;
  logic [WORD_W-1:0] write_word;
  logic [WORD_W-1:0] read_word;
  logic [WORD_W-1:0] center_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q      <= '0;
      hi_valid_q <= 1'b0;
    end else if (tick_q) begin
      row_q      <= row_q + 1'b1;
      hi_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick_q) begin
      hi_tag_q <= in_tag_i;
      for (int c = 0; c < HALF; c++) hi_data_q[c] <= in_data_i[c+HALF];
    end
  end

  always_comb begin
    for (int c = 0; c < HALF; c++) lo_data[c] = in_data_i[c];
  end

  assign delay_write = tick_q ? in_valid_i : hi_valid_q;
  assign write_addr  = tick_q ? {row_q, 1'b0} : {row_q - 1'b1, 1'b1};
  assign write_word  = tick_q ? {in_tag_i, lo_data} : {hi_tag_q, hi_data_q};
  assign read_addr   = {row_q - ROW_W'(CENTER), tick_q};

  lbf_sram_2p #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(WORD_W)
  ) u_delay (
      .clk_i  (clk_i),
      .we_i   (delay_write),
      .waddr_i(write_addr),
      .wdata_i(write_word),
      .re_i   (1'b1),
      .raddr_i(read_addr),
      .rdata_o(read_word)
  );

  always_ff @(posedge clk_i) begin
    center_word_q <= read_word;
  end

  // TAP RING
  // Odd-index samples of a line that this stage filters, by index bits RING_W to 1. Every
  // tap of an even centre is one of them. A slot also keeps the next index bit and the line
  // parity, so a tap past the line end, whose slot still holds the sample RING_SLOTS odd
  // indices back, is rejected.
  logic in_filter;
  logic ring_write;
  logic [RING_W-1:0] ring_slot;
  logic [RING_SLOTS-1:0] ring_valid_q;
  logic [RING_SLOTS-1:0] ring_parity_q;
  logic [RING_SLOTS-1:0] ring_lap_q;
  logic [RING_SLOTS-1:0] ring_last_q;
  logic [RING_SLOTS-1:0][NUM_CHANNELS-1:0][IN_W-1:0] ring_data_q;

  assign in_filter  = (desc_i[in_tag_i.slot].entry.decimation >= lbf_dec_e'(STAGE));
  assign ring_write = tick_q && in_valid_i && in_tag_i.index[0] && in_filter;
  assign ring_slot  = in_tag_i.index[RING_W:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_valid_q <= '0;
    end else if (ring_write) begin
      ring_valid_q[ring_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_write) begin
      ring_parity_q[ring_slot] <= in_parity_i;
      ring_lap_q[ring_slot]    <= in_tag_i.index[RING_W+1];
      ring_last_q[ring_slot]   <= in_tag_i.last;
      for (int c = 0; c < NUM_CHANNELS; c++) ring_data_q[ring_slot][c] <= in_data_i[c];
    end
  end

  // TAP PAIRS
  // Channels 0 to 3 (beams 0 and 1) are served in the second cycle of the period and
  // channels 4 to 7 in the next tick cycle. A tap is used only inside the centre's line,
  // which gives the zero padding at both ends.
  lbf_tag_t center_tag;
  logic [INDEX_W-1:0] center_index;
  logic [HALFBAND_PAIRS-1:0] use_newer;
  logic [HALFBAND_PAIRS-1:0] use_older;
  logic [RING_W-1:0] newer_slot[HALFBAND_PAIRS];
  logic [RING_W-1:0] older_slot[HALFBAND_PAIRS];
  logic signed [IN_W-1:0] center[HALF];
  logic signed [IN_W:0] pair[HALF][HALFBAND_PAIRS];

  assign center_tag   = lbf_tag_t'(center_word_q[WORD_W-1-:TAG_W]);
  assign center_index = center_tag.index;

  always_comb begin
    for (int t = 0; t < HALFBAND_PAIRS; t++) begin
      logic [INDEX_W-1:0] newer_index, older_index;
      newer_index = center_index + INDEX_W'(2 * t + 1);
      older_index = center_index - INDEX_W'(2 * t + 1);
      newer_slot[t] = newer_index[RING_W:1];
      older_slot[t] = older_index[RING_W:1];
      use_newer[t] = ring_valid_q[newer_slot[t]] &&
          (ring_parity_q[newer_slot[t]] == parity_q[CENTER]) &&
          (ring_lap_q[newer_slot[t]] == newer_index[RING_W+1]);
      use_older[t] = ring_valid_q[older_slot[t]] &&
          (ring_parity_q[older_slot[t]] == parity_q[CENTER]) &&
          (ring_lap_q[older_slot[t]] == older_index[RING_W+1]) &&
          (center_index >= INDEX_W'(2 * t + 1));
    end
  end

  always_comb begin
    for (int i = 0; i < HALF; i++) begin
      int c;
      c = tick_q ? i + HALF : i;
      center[i] = $signed(center_word_q[i*IN_W+:IN_W]);
      for (int t = 0; t < HALFBAND_PAIRS; t++) begin
        logic signed [IN_W:0] newer, older;
        newer = use_newer[t] ? (IN_W + 1)'($signed(ring_data_q[newer_slot[t]][c])) : '0;
        older = use_older[t] ? (IN_W + 1)'($signed(ring_data_q[older_slot[t]][c])) : '0;
        pair[i][t] = newer + older;
      end
    end
  end

  // CONTROL
  logic filter, filter_q;
  logic next_last;
  logic pending_valid_q, pending_parity_q;
  lbf_tag_t pending_tag_q;

  assign filter = (desc_i[center_tag.slot].entry.decimation >= lbf_dec_e'(STAGE));
  assign next_last = use_newer[0] && ring_last_q[newer_slot[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
    end else if (!tick_q) begin
      pending_valid_q <= valid_q[CENTER] && (!filter || !center_tag.index[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tick_q) begin
      filter_q         <= filter;
      pending_parity_q <= parity_q[CENTER];
      pending_tag_q    <= center_tag;
      if (filter) begin
        pending_tag_q.index <= center_tag.index >> 1;
        pending_tag_q.last  <= next_last;
      end
    end
  end

  // PRODUCTS
  logic signed [ACC_W-1:0] term_q  [HALF] [HALFBAND_PAIRS];
  logic signed [ IN_W-1:0] center_q[HALF];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < HALF; i++) begin
      center_q[i] <= center[i];
      for (int t = 0; t < HALFBAND_PAIRS; t++) begin
        term_q[i][t] <= ACC_W'(HALFBAND_ODD[t]) * ACC_W'(pair[i][t]);
      end
    end
  end

  // SUMS
  // The low half is summed in the tick cycle and the high half in the next cycle.
  logic signed [OUT_W-1:0] result[HALF];

  always_comb begin
    for (int i = 0; i < HALF; i++) begin
      logic signed [ACC_W-1:0] sum;
      sum = (ACC_W'(center_q[i]) <<< (HALFBAND_SHIFT - 1)) + ACC_W'(1 << (HALFBAND_SHIFT - 1));
      for (int t = 0; t < HALFBAND_PAIRS; t++) sum += term_q[i][t];
      result[i] = filter_q ? OUT_W'(sum >>> HALFBAND_SHIFT) : OUT_W'(center_q[i]);
    end
  end

  // OUTPUT
  logic signed [OUT_W-1:0] low_q[HALF];
  logic signed [OUT_W-1:0] out_q[NUM_CHANNELS];
  logic out_valid_q, out_parity_q;
  lbf_tag_t out_tag_q;

  always_ff @(posedge clk_i) begin
    if (tick_q) begin
      low_q <= result;
    end else begin
      for (int i = 0; i < HALF; i++) begin
        out_q[i]      <= low_q[i];
        out_q[i+HALF] <= result[i];
      end
      out_parity_q <= pending_parity_q;
      out_tag_q    <= pending_tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (!tick_q) begin
      out_valid_q <= pending_valid_q;
    end
  end

  assign out_valid_o  = out_valid_q && tick_q;
  assign out_parity_o = out_parity_q;
  assign out_tag_o    = out_tag_q;
  assign out_data_o   = out_q;

  logic unused_period;
  assign unused_period = ^tb_i.period;

  // ASSERTIONS
  `LBF_ASSERT(a_tick_copy, tick_q == tb_i.tick)
  // The ring keeps a line's tail apart from the next line's head only for whole lines.
  logic whole_line;
  logic neighbour_masked;

  assign whole_line = desc_i[in_tag_i.slot].entry.num_samples[QUANTUM_W-1:0] == '0;
  assign neighbour_masked = valid_q[CENTER] && valid_q[CENTER-STRIDE] &&
      (parity_q[CENTER-STRIDE] != parity_q[CENTER]);

  `LBF_ASSERT(a_input_on_tick, in_valid_i |-> tb_i.tick)
  `LBF_ASSERT(a_whole_lines, in_valid_i && in_tag_i.first && in_filter |-> whole_line)
  `LBF_ASSERT_KNOWN(a_out_valid_known, out_valid_o)

  // COVER POINTS
  `LBF_COVER(c_neighbour_masked, !tb_i.tick && neighbour_masked)

endmodule
