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

  localparam int unsigned NUM_IQ = 2 * NUM_BEAMS;  // I and Q of every beam
  localparam int unsigned MIX_W = 28;
  localparam int unsigned OUT_W = MIX_W + 3;
  localparam logic [3:0] SELFTEST_SHIFT = 4'd8;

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

  // HALFBAND CHAIN
  logic stage1_valid, stage1_parity;
  lbf_tag_t stage1_tag;
  logic signed [MIX_W:0] stage1_data[NUM_IQ];
  logic stage2_valid, stage2_parity;
  lbf_tag_t stage2_tag;
  logic signed [MIX_W+1:0] stage2_data[NUM_IQ];
  logic stage3_valid, stage3_parity;
  lbf_tag_t stage3_tag;
  logic signed [OUT_W-1:0] stage3_data[NUM_IQ];

  lbf_ddc_halfband #(
      .STAGE(1),
      .IN_W (MIX_W)
  ) u_stage1 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tb_i        (tb_i),
      .tick_next_i (tick_next_i),
      .desc_i      (desc_i),
      .in_valid_i  (mix_valid),
      .in_parity_i (mix_parity),
      .in_tag_i    (mix_tag),
      .in_data_i   (mix_data),
      .out_valid_o (stage1_valid),
      .out_parity_o(stage1_parity),
      .out_tag_o   (stage1_tag),
      .out_data_o  (stage1_data)
  );

  lbf_ddc_halfband #(
      .STAGE(2),
      .IN_W (MIX_W + 1)
  ) u_stage2 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tb_i        (tb_i),
      .tick_next_i (tick_next_i),
      .desc_i      (desc_i),
      .in_valid_i  (stage1_valid),
      .in_parity_i (stage1_parity),
      .in_tag_i    (stage1_tag),
      .in_data_i   (stage1_data),
      .out_valid_o (stage2_valid),
      .out_parity_o(stage2_parity),
      .out_tag_o   (stage2_tag),
      .out_data_o  (stage2_data)
  );

  lbf_ddc_halfband #(
      .STAGE(3),
      .IN_W (MIX_W + 2)
  ) u_stage3 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tb_i        (tb_i),
      .tick_next_i (tick_next_i),
      .desc_i      (desc_i),
      .in_valid_i  (stage2_valid),
      .in_parity_i (stage2_parity),
      .in_tag_i    (stage2_tag),
      .in_data_i   (stage2_data),
      .out_valid_o (stage3_valid),
      .out_parity_o(stage3_parity),
      .out_tag_o   (stage3_tag),
      .out_data_o  (stage3_data)
  );

  // OUTPUT ROUNDING
  logic y_valid_q;
  lbf_tag_t y_tag_q;
  logic signed [OUT_W-1:0] y_q[NUM_IQ];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_valid_q <= 1'b0;
    end else if (tick_q) begin
      y_valid_q <= stage3_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick_q && stage3_valid) begin
      y_tag_q <= stage3_tag;
      y_q     <= stage3_data;
    end
  end

  lbf_desc_t y_desc;
  logic [3:0] shift;
  logic signed [IQ_W-1:0] rounded[NUM_IQ];
  logic [NUM_IQ-1:0] saturated;

  assign y_desc = desc_i[y_tag_q.slot];
  assign shift = (y_desc.bank == BANK_SELFTEST) ? SELFTEST_SHIFT :
      bank_regs_i[y_desc.bank[0]].output_shift;

  always_comb begin
    for (int c = 0; c < NUM_IQ; c++) begin
      logic signed [OUT_W:0] biased;
      logic signed [OUT_W:0] shifted;
      biased = (shift == '0) ? (OUT_W + 1)'(y_q[c]) :
          (OUT_W + 1)'(y_q[c]) + ((OUT_W + 1)'(1) << (shift - 1'b1));
      shifted = biased >>> shift;
      saturated[c] = (shifted > (OUT_W + 1)'(32767)) || (shifted < -(OUT_W + 1)'(32768));
      if (shifted > (OUT_W + 1)'(32767)) rounded[c] = 16'sh7fff;
      else if (shifted < -(OUT_W + 1)'(32768)) rounded[c] = -16'sh8000;
      else rounded[c] = IQ_W'(shifted);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_valid_o <= 1'b0;
      iq_tag_o   <= '0;
      iq_o       <= '0;
      iq_sat_o   <= 1'b0;
    end else begin
      iq_valid_o <= !tick_q && y_valid_q;
      if (!tick_q && y_valid_q) begin
        iq_tag_o <= y_tag_q;
        iq_sat_o <= |saturated;
        for (int b = 0; b < NUM_BEAMS; b++) begin
          iq_o[b].i <= rounded[2*b];
          iq_o[b].q <= rounded[2*b+1];
        end
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{stage3_parity, y_desc};

  // ASSERTIONS
  `LBF_ASSERT(a_tick_copy, tick_q == tb_i.tick)
  `LBF_ASSERT(a_iq_on_tick, iq_valid_o |-> tb_i.tick)
  `LBF_ASSERT(a_iq_single_cycle, iq_valid_o |=> !iq_valid_o)
  `LBF_ASSERT_KNOWN(a_iq_valid_known, iq_valid_o)

endmodule
