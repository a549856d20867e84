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

  localparam int unsigned STRIDE = 1 << (STAGE - 1);
  localparam int unsigned CENTER = 5 * STRIDE;
  localparam int unsigned LENGTH = 2 * CENTER + 1;
  localparam int unsigned ACC_W = OUT_W + HALFBAND_SHIFT + 1;

  if (HALFBAND_TAP2 != 0 || HALFBAND_TAP4 != 0) begin : gen_bad_taps
    $error("the halfband taps at even offsets must be zero");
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

  logic signed [IN_W:0] pair[NUM_CHANNELS][3];  // offsets 1, 3, 5
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int t = 0; t < 3; t++) begin
        logic signed [IN_W:0] newer, older;
        newer = use_tap[CENTER-(2*t+1)*STRIDE] ?
            (IN_W + 1)'($signed(data_q[CENTER-(2*t+1)*STRIDE][c])) : '0;
        older = use_tap[CENTER+(2*t+1)*STRIDE] ?
            (IN_W + 1)'($signed(data_q[CENTER+(2*t+1)*STRIDE][c])) : '0;
        pair[c][t] = newer + older;
      end
    end
  end

  // PRODUCTS
  logic filter;
  lbf_tag_t center_tag;
  logic next_last;

  assign center_tag = tag_q[CENTER];
  assign filter = (desc_i[center_tag.slot].entry.decimation >= lbf_dec_e'(STAGE));
  assign next_last = use_tap[CENTER-STRIDE] && tag_q[CENTER-STRIDE].last;

  logic signed [ACC_W-1:0] term_q  [NUM_CHANNELS] [4];  // centre, offsets 1, 3, 5
  logic signed [ IN_W-1:0] center_q[NUM_CHANNELS];
  logic result_valid_q, result_filter_q, result_parity_q;
  lbf_tag_t result_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else if (!tb_i.tick) begin
      result_valid_q <= valid_q[CENTER] && (!filter || !center_tag.index[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tb_i.tick) begin
      result_filter_q <= filter;
      result_parity_q <= parity_q[CENTER];
      result_tag_q    <= center_tag;
      if (filter) begin
        result_tag_q.index <= center_tag.index >> 1;
        result_tag_q.last  <= next_last;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        center_q[c]  <= $signed(data_q[CENTER][c]);
        term_q[c][0] <= ACC_W'(HALFBAND_TAP0) * ACC_W'($signed(data_q[CENTER][c]));
        term_q[c][1] <= ACC_W'(HALFBAND_TAP1) * ACC_W'(pair[c][0]);
        term_q[c][2] <= ACC_W'(HALFBAND_TAP3) * ACC_W'(pair[c][1]);
        term_q[c][3] <= ACC_W'(HALFBAND_TAP5) * ACC_W'(pair[c][2]);
      end
    end
  end

  // SUM
  // The sum is formed in the tick cycle and taken by the next stage at its end.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic signed [ACC_W-1:0] sum;
      sum = term_q[c][0] + term_q[c][1] + term_q[c][2] + term_q[c][3] +
          ACC_W'(1 << (HALFBAND_SHIFT - 1));
      out_data_o[c] = result_filter_q ? OUT_W'(sum >>> HALFBAND_SHIFT) : OUT_W'(center_q[c]);
    end
  end

  assign out_valid_o  = result_valid_q && tb_i.tick;
  assign out_parity_o = result_parity_q;
  assign out_tag_o    = result_tag_q;

  logic unused_period;
  assign unused_period = ^tb_i.period;

  // ASSERTIONS
  `LBF_ASSERT(a_input_on_tick, in_valid_i |-> tb_i.tick)
  `LBF_ASSERT_KNOWN(a_out_valid_known, out_valid_o)

  // COVER POINTS
  `LBF_COVER(c_neighbour_masked,
             !tb_i.tick && valid_q[CENTER] && valid_q[CENTER-STRIDE] && !use_tap[CENTER-STRIDE])

endmodule
