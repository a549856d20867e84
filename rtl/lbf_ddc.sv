// Depth gain, NCO mixing and halfband decimation to I/Q.
module lbf_ddc
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic tick_next_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input lbf_bank_regs_t bank_regs_i[NUM_BANKS],
    input logic [GAIN_W-1:0] gain_i[NUM_BANKS][GAIN_TABLE_LEN],
    input logic rf_valid_i,
    input lbf_tag_t rf_tag_i,
    input logic [NUM_BEAMS-1:0][RF_W-1:0] rf_beam_i,
    output logic iq_valid_o,
    output lbf_tag_t iq_tag_o,
    output lbf_iq_t [NUM_BEAMS-1:0] iq_o,
    output logic iq_sat_o
);

  `include "lbf_assert.svh"

  // TICK COPY
  logic tick_q;
  logic tick_change;

  assign tick_change = tick_next_i ^ tick_q;

  lbf_tick_copy u_tick_copy (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .change_i(tick_change),
      .tick_o  (tick_q)
  );

  localparam int unsigned NUM_IQ = 2 * NUM_BEAMS;  // I and Q of every beam
  localparam int unsigned MIX_W = 28;
  localparam int unsigned OUT_W = MIX_W + 3;
  localparam logic [3:0] SELFTEST_SHIFT = 4'd0;
  localparam int unsigned LANE_CHANNELS = 4;
  localparam int unsigned ROW_W = 6;  // alignment RAM rows, by due period
  localparam int unsigned WORD_W = 1 + $bits(lbf_tag_t) + NUM_IQ * IQ_W;
  localparam logic [ROW_W-1:0] DEC2_AHEAD = ROW_W'(59);  // due period minus the load period
  localparam logic [ROW_W-1:0] DEC4_AHEAD = ROW_W'(38);  // due period minus the write period

  // GAIN AND MIXING
  logic mix_valid, mix_parity;
  lbf_tag_t mix_tag;
  logic signed [MIX_W-1:0] mix_data[NUM_IQ];

  lbf_ddc_mix u_mix (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tb_i        (tb_i),
      .tick_next_i (tick_next_i),
      .desc_i      (desc_i),
      .bank_regs_i (bank_regs_i),
      .gain_i      (gain_i),
      .rf_valid_i  (rf_valid_i),
      .rf_tag_i    (rf_tag_i),
      .rf_beam_i   (rf_beam_i),
      .mix_valid_o (mix_valid),
      .mix_parity_o(mix_parity),
      .mix_tag_o   (mix_tag),
      .mix_data_o  (mix_data)
  );

  // HALFBAND STAGES
  logic stage1_valid, stage1_parity;
  lbf_tag_t stage1_tag;
  logic [1:0] stage1_channel;
  logic signed [MIX_W:0] stage1_data[2];
  logic stage2_valid, stage2_parity;
  lbf_tag_t stage2_tag;
  logic [2:0] stage2_channel;
  logic signed [MIX_W+1:0] stage2_data;
  logic stage3_valid;
  lbf_tag_t stage3_tag;
  logic [2:0] stage3_channel;
  logic signed [OUT_W-1:0] stage3_data;

  lbf_ddc_stage1 #(
      .IN_W(MIX_W)
  ) u_stage1 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_i       (desc_i),
      .in_valid_i   (mix_valid),
      .in_parity_i  (mix_parity),
      .in_tag_i     (mix_tag),
      .in_data_i    (mix_data),
      .out_valid_o  (stage1_valid),
      .out_parity_o (stage1_parity),
      .out_tag_o    (stage1_tag),
      .out_channel_o(stage1_channel),
      .out_data_o   (stage1_data)
  );

  lbf_ddc_stage2 #(
      .IN_W(MIX_W + 1)
  ) u_stage2 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_i       (desc_i),
      .in_valid_i   (stage1_valid),
      .in_parity_i  (stage1_parity),
      .in_tag_i     (stage1_tag),
      .in_channel_i (stage1_channel),
      .in_data_i    (stage1_data),
      .out_valid_o  (stage2_valid),
      .out_parity_o (stage2_parity),
      .out_tag_o    (stage2_tag),
      .out_channel_o(stage2_channel),
      .out_data_o   (stage2_data)
  );

  lbf_ddc_stage3 #(
      .IN_W(MIX_W + 2)
  ) u_stage3 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_i       (desc_i),
      .in_valid_i   (stage2_valid),
      .in_parity_i  (stage2_parity),
      .in_tag_i     (stage2_tag),
      .in_channel_i (stage2_channel),
      .in_data_i    (stage2_data),
      .out_valid_o  (stage3_valid),
      .out_tag_o    (stage3_tag),
      .out_channel_o(stage3_channel),
      .out_data_o   (stage3_data)
  );

  // OUTPUT ROUNDING
  function automatic logic [3:0] output_shift(lbf_bank_e bank, lbf_bank_regs_t regs[NUM_BANKS]);
    return (bank == BANK_SELFTEST) ? SELFTEST_SHIFT : regs[bank[0]].output_shift;
  endfunction

  // Rounded and saturated value, with the saturation flag above it.
  function automatic logic [IQ_W:0] round_output(logic signed [OUT_W-1:0] value, logic [3:0] shift);
    logic signed [OUT_W:0] biased;
    logic signed [OUT_W:0] shifted;
    biased = (shift == '0) ? (OUT_W + 1)'(value) :
        (OUT_W + 1)'(value) + ((OUT_W + 1)'(1) << (shift - 1'b1));
    shifted = biased >>> shift;
    if (shifted > (OUT_W + 1)'(32767)) return {1'b1, 16'sh7fff};
    else if (shifted < -(OUT_W + 1)'(32768)) return {1'b1, -16'sh8000};
    else return {1'b0, IQ_W'(shifted)};
  endfunction

  lbf_desc_t stage1_desc, stage2_desc, stage3_desc;
  logic [IQ_W:0] rounded1 [2];
  logic [IQ_W:0] rounded2;
  logic [IQ_W:0] rounded3;
  logic final1, final2, final3;

  assign stage1_desc = desc_i[stage1_tag.slot];
  assign stage2_desc = desc_i[stage2_tag.slot];
  assign stage3_desc = desc_i[stage3_tag.slot];
  assign final1 = stage1_valid && stage1_desc.entry.decimation == DEC_2;
  assign final2 = stage2_valid && stage2_desc.entry.decimation == DEC_4;
  assign final3 = stage3_valid;

  for (genvar lane = 0; lane < 2; lane++) begin : gen_round1
    assign rounded1[lane] = round_output(
        OUT_W'(stage1_data[lane]), output_shift(stage1_desc.bank, bank_regs_i)
    );
  end
  assign rounded2 = round_output(OUT_W'(stage2_data), output_shift(stage2_desc.bank, bank_regs_i));
  assign rounded3 = round_output(stage3_data, output_shift(stage3_desc.bank, bank_regs_i));

  // OUTPUT WORDS
  // Each source has its own word, because the tail of one line and the head of the next can
  // finish outputs in the same cycles. A decimation-2 word is complete at the end of a
  // second cycle, a decimation-4 word at the end of a tick cycle.
  logic [LANE_CHANNELS-2:0][IQ_W-1:0] word2_q[2];  // channels 0 to 2 of each lane
  logic [NUM_IQ-1:0][IQ_W-1:0] word4_q, word8_q;
  logic sat2_q, sat4_q, sat8_q;
  lbf_tag_t tag4_q, tag8_q;
  logic last2, last4, last8;

  assign last2 = final1 && stage1_channel == 2'(LANE_CHANNELS - 1);
  assign last4 = final2 && stage2_channel == '1;
  assign last8 = final3 && stage3_channel == '1;

  always_ff @(posedge clk_i) begin
    if (final1) begin
      if (!last2) begin
        word2_q[0][stage1_channel] <= rounded1[0][IQ_W-1:0];
        word2_q[1][stage1_channel] <= rounded1[1][IQ_W-1:0];
      end
      sat2_q <= (stage1_channel != '0 && sat2_q) || rounded1[0][IQ_W] || rounded1[1][IQ_W];
    end
    if (final2) begin
      word4_q[stage2_channel] <= rounded2[IQ_W-1:0];
      sat4_q <= (stage2_channel != '0 && sat4_q) || rounded2[IQ_W];
    end
    if (last4) tag4_q <= stage2_tag;
    if (final3) begin
      word8_q[stage3_channel] <= rounded3[IQ_W-1:0];
      sat8_q <= (stage3_channel != '0 && sat8_q) || rounded3[IQ_W];
    end
    if (last8) tag8_q <= stage3_tag;
  end

  // The decimation-2 word moves to the write register whole, since the next output starts
  // filling the word in the following cycle.
  logic [WORD_W-1:0] write2_q;
  logic [ROW_W-1:0] row2_q;
  logic pending2_q;
  logic ready4_q;
  logic [1:0] ready8_q;

  always_ff @(posedge clk_i) begin
    if (last2) begin
      write2_q <= {
        sat2_q || rounded1[0][IQ_W] || rounded1[1][IQ_W],
        stage1_tag,
        rounded1[1][IQ_W-1:0],
        word2_q[1],
        rounded1[0][IQ_W-1:0],
        word2_q[0]
      };
      row2_q <= tb_i.period[ROW_W-1:0] + DEC2_AHEAD;
    end
  end

  // ALIGNMENT RAM
  // Rows are read in tick cycles, one period ahead of the due period, and written in
  // second cycles, the decimation-4 word first.
  logic [(1<<ROW_W)-1:0] row_valid_q;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] write_row;
  logic read;
  logic write2, write4;
  logic read_q;
  logic ram_req;
  logic [ROW_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;

  assign read_row = tb_i.period[ROW_W-1:0] + 1'b1;
  assign write_row = tb_i.period[ROW_W-1:0] + DEC4_AHEAD;
  assign read = tick_q && row_valid_q[read_row];
  assign write4 = !tick_q && ready4_q;
  assign write2 = !tick_q && pending2_q && !ready4_q;
  assign ram_req = read || write4 || write2;
  assign ram_addr = read ? read_row : write4 ? write_row : row2_q;
  assign ram_wdata = write4 ? {sat4_q, tag4_q, word4_q} : write2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
      pending2_q  <= 1'b0;
      ready4_q    <= 1'b0;
      ready8_q    <= '0;
      read_q      <= 1'b0;
    end else begin
      if (read) row_valid_q[read_row] <= 1'b0;
      if (write4) row_valid_q[write_row] <= 1'b1;
      if (write2) row_valid_q[row2_q] <= 1'b1;
      pending2_q <= last2 || (pending2_q && !write2);
      ready4_q   <= last4 || (ready4_q && !write4);
      ready8_q   <= {ready8_q[0], last8};
      read_q     <= read;
    end
  end

  lbf_sram_1p #(
      .DEPTH(1 << ROW_W),
      .WIDTH(WORD_W)
  ) u_align (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (!read),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // OUTPUT REGISTER
  // A read row and a decimation-8 word both load in a second cycle, for the tick cycle
  // that follows, and never for the same period.
  logic due8;

  assign due8 = !tick_q && ready8_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_valid_o <= 1'b0;
      iq_tag_o   <= '0;
      iq_o       <= '0;
      iq_sat_o   <= 1'b0;
    end else begin
      iq_valid_o <= read_q || due8;
      if (read_q) begin
        {iq_sat_o, iq_tag_o, iq_o} <= ram_rdata;
      end else if (due8) begin
        {iq_sat_o, iq_tag_o, iq_o} <= {sat8_q, tag8_q, word8_q};
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{tb_i.period[PERIOD_W-1:ROW_W], stage1_desc, stage2_desc, stage3_desc};

  // ASSERTIONS
  `LBF_ASSERT(a_tick_copy, tick_q == tb_i.tick)
  `LBF_ASSERT(a_iq_on_tick, iq_valid_o |-> tb_i.tick)
  `LBF_ASSERT(a_iq_single_cycle, iq_valid_o |=> !iq_valid_o)
  `LBF_ASSERT_KNOWN(a_iq_valid_known, iq_valid_o)
  `LBF_ASSERT(a_dec2_word_in_second_cycle, last2 |-> !tick_q)
  `LBF_ASSERT(a_dec4_word_in_tick_cycle, last4 |-> tick_q)
  `LBF_ASSERT(a_dec8_word_in_second_cycle, last8 |-> !tick_q)
  `LBF_ASSERT(a_dec2_word_written, last2 && pending2_q |-> write2)
  `LBF_ASSERT(a_write_free_row4, write4 |-> !row_valid_q[write_row])
  `LBF_ASSERT(a_write_free_row2, write2 |-> !row_valid_q[row2_q])
  `LBF_ASSERT(a_one_output, !(read_q && due8))
  `LBF_ASSERT_KNOWN_IF(a_align_wdata_known, ram_req && !read, ram_wdata)
  `LBF_ASSERT(a_stage3_dec8, stage3_valid |-> stage3_desc.entry.decimation == DEC_8)

  // COVER POINTS
  `LBF_COVER(c_dec2_word_deferred, !tick_q && pending2_q && ready4_q)

endmodule
