// One halfband decimation stage on a period-rate shift register with line-edge masking.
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

  localparam int unsigned HALF = NUM_CHANNELS / 2;  // channels served per cycle
  localparam int unsigned STRIDE = 1 << (STAGE - 1);
  localparam int unsigned CENTER = (2 * HALFBAND_PAIRS - 1) * STRIDE;
  localparam int unsigned LENGTH = 2 * CENTER + 1;
  localparam int unsigned ACC_W = OUT_W + HALFBAND_SHIFT + 1;

  if (HALFBAND_CENTER != (1 << (HALFBAND_SHIFT - 1))) begin : gen_bad_center
    $error("the halfband centre tap must be one half");
  end

  // SHIFT REGISTER
  // Packed vectors keep synthesis from inferring a memory, because every position is read
  // in parallel.
  logic [LENGTH-1:0] valid_q;
  logic [LENGTH-1:0] parity_q;
  lbf_tag_t [LENGTH-1:0] tag_q;
  logic [LENGTH-1:0][NUM_CHANNELS-1:0][IN_W-1:0] data_q;
  logic [NUM_CHANNELS-1:0][IN_W-1:0] in_data;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) in_data[c] = in_data_i[c];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (tb_i.tick) begin
      valid_q <= {valid_q[LENGTH-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (tb_i.tick) begin
      parity_q <= {parity_q[LENGTH-2:0], in_parity_i};
      tag_q    <= {tag_q[LENGTH-2:0], in_tag_i};
      data_q   <= {data_q[LENGTH-2:0], in_data};
    end
  end

  // TAP MASKS
  // A tap is used only inside the centre's line, which gives the zero padding at both ends.
  logic [LENGTH-1:0] use_tap;
  always_comb begin
    for (int p = 0; p < LENGTH; p++) begin
      use_tap[p] = valid_q[p] && (parity_q[p] == parity_q[CENTER]);
    end
  end

  // TAP PAIRS
  // Channels 0 to 3 (beams 0 and 1) are served in the second cycle of the period and
  // channels 4 to 7 in the next tick cycle, while the shift register holds still.
  logic signed [IN_W-1:0] center[HALF];
  logic signed [  IN_W:0] pair  [HALF] [HALFBAND_PAIRS];

  always_comb begin
    for (int i = 0; i < HALF; i++) begin
      int c;
      c = tb_i.tick ? i + HALF : i;
      center[i] = $signed(data_q[CENTER][c]);
      for (int t = 0; t < HALFBAND_PAIRS; t++) begin
        logic signed [IN_W:0] newer, older;
        newer = use_tap[CENTER-(2*t+1)*STRIDE] ?
            (IN_W + 1)'($signed(data_q[CENTER-(2*t+1)*STRIDE][c])) : '0;
        older = use_tap[CENTER+(2*t+1)*STRIDE] ?
            (IN_W + 1)'($signed(data_q[CENTER+(2*t+1)*STRIDE][c])) : '0;
        pair[i][t] = newer + older;
      end
    end
  end

  // CONTROL
  logic filter, filter_q;
  lbf_tag_t center_tag;
  logic next_last;
  logic pending_valid_q, pending_parity_q;
  lbf_tag_t pending_tag_q;

  assign center_tag = tag_q[CENTER];
  assign filter = (desc_i[center_tag.slot].entry.decimation >= lbf_dec_e'(STAGE));
  assign next_last = use_tap[CENTER-STRIDE] && tag_q[CENTER-STRIDE].last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
    end else if (!tb_i.tick) begin
      pending_valid_q <= valid_q[CENTER] && (!filter || !center_tag.index[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tb_i.tick) begin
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
    if (tb_i.tick) begin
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
    end else if (!tb_i.tick) begin
      out_valid_q <= pending_valid_q;
    end
  end

  assign out_valid_o  = out_valid_q && tb_i.tick;
  assign out_parity_o = out_parity_q;
  assign out_tag_o    = out_tag_q;
  assign out_data_o   = out_q;

  logic unused_period;
  assign unused_period = ^tb_i.period;

  // ASSERTIONS
  `LBF_ASSERT(a_input_on_tick, in_valid_i |-> tb_i.tick)
  `LBF_ASSERT_KNOWN(a_out_valid_known, out_valid_o)

  // COVER POINTS
  `LBF_COVER(c_neighbour_masked,
             !tb_i.tick && valid_q[CENTER] && valid_q[CENTER-STRIDE] && !use_tap[CENTER-STRIDE])

endmodule
