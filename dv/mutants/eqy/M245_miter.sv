// Miter of the gain and mixing unit and its copy with mutant M245 under the time base of lbf_ingest.
module lbf_ddc_mix_miter
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic lock_i,
    input logic sample_i,
    input logic [PERIOD_W-1:0] period_i,
    input lbf_desc_t [NUM_SLOTS-1:0] desc,
    input lbf_bank_regs_t [NUM_BANKS-1:0] bank_regs,
    input logic [NUM_BANKS-1:0][GAIN_TABLE_LEN-1:0][GAIN_W-1:0] gain,
    input lbf_tag_t rf_tag,
    input logic [NUM_BEAMS-1:0][RF_W-1:0] rf_beam
);

  localparam int unsigned NUM_CHANNELS = 2 * NUM_BEAMS;
  localparam int unsigned MIX_W = 28;

  // RESET
  // Reset is applied in the first cycle only. The registers that reset does not clear start
  // free and independent in the two copies, which covers what a later reset leaves. The NCO
  // of the copy is not read, see the notes of M245.sby.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // TIME BASE
  // The lock, tick and tick_next logic of lbf_ingest: the tick is low until the lock and
  // alternates from the cycle after it. Samples come only in tick cycles.
  logic locked_q;
  logic tick_q;
  lbf_timebase_t tb;
  logic tick_next;
  logic rf_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      tick_q   <= 1'b0;
    end else if (!locked_q) begin
      locked_q <= lock_i;
    end else begin
      tick_q <= !tick_q;
    end
  end

  assign tb.tick   = tick_q;
  assign tb.period = period_i;
  assign tick_next = tick_q ^ locked_q;
  assign rf_valid  = tick_q && sample_i;

  lbf_desc_t desc_array[NUM_SLOTS];
  lbf_bank_regs_t bank_array[NUM_BANKS];
  logic [GAIN_W-1:0] gain_array[NUM_BANKS][GAIN_TABLE_LEN];

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) desc_array[s] = desc[s];
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_array[b] = bank_regs[b];
      for (int k = 0; k < GAIN_TABLE_LEN; k++) gain_array[b][k] = gain[b][k];
    end
  end

  // ORIGINAL AND MUTANT
  logic gold_valid, gate_valid;
  logic gold_parity, gate_parity;
  lbf_tag_t gold_tag, gate_tag;
  logic signed [MIX_W-1:0] gold_data[NUM_CHANNELS];
  logic signed [MIX_W-1:0] gate_data[NUM_CHANNELS];

  lbf_ddc_mix gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tb_i        (tb),
      .tick_next_i (tick_next),
      .desc_i      (desc_array),
      .bank_regs_i (bank_array),
      .gain_i      (gain_array),
      .rf_valid_i  (rf_valid),
      .rf_tag_i    (rf_tag),
      .rf_beam_i   (rf_beam),
      .mix_valid_o (gold_valid),
      .mix_parity_o(gold_parity),
      .mix_tag_o   (gold_tag),
      .mix_data_o  (gold_data)
  );

  // SHARED RESULTS
  // The copy takes the NCO outputs of the original, and its gain, gained beams and mixed
  // beams where the valid bit of their operands is set, see the notes of M245.sby.
  logic [GAIN_W-1:0] shared_gain;
  logic signed [MIX_W-1:0] shared_gained[2];
  logic signed [MIX_W-1:0] shared_mixed[4];
  logic signed [15:0] shared_cos, shared_nsin;

  always_comb begin
    shared_gain = gold.gain;
    shared_cos  = gold.nco_cos;
    shared_nsin = gold.nco_nsin;
    for (int k = 0; k < 2; k++) shared_gained[k] = gold.gained[k];
    for (int c = 0; c < 4; c++) shared_mixed[c] = gold.mixed[c];
  end

  lbf_ddc_mix_mutant gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tb_i           (tb),
      .tick_next_i    (tick_next),
      .desc_i         (desc_array),
      .bank_regs_i    (bank_array),
      .gain_i         (gain_array),
      .rf_valid_i     (rf_valid),
      .rf_tag_i       (rf_tag),
      .rf_beam_i      (rf_beam),
      .mix_valid_o    (gate_valid),
      .mix_parity_o   (gate_parity),
      .mix_tag_o      (gate_tag),
      .mix_data_o     (gate_data),
      .shared_gain_i  (shared_gain),
      .shared_gained_i(shared_gained),
      .shared_mixed_i (shared_mixed),
      .shared_cos_i   (shared_cos),
      .shared_nsin_i  (shared_nsin)
  );

  // TIME BASE INVARIANTS
  // A sample enters only after the lock, and the tick copies follow the tick.
  always_comb begin
    if (rst_ni) begin
      if (!locked_q) assert (!tick_q);
      assert (gold.tick_q == tick_q);
      assert (gate.tick_q == tick_q);
      if (gold.valid0_q || gold.valid1_q || gold.valid2_q) assert (locked_q);
    end
  end

  // EQUAL CONTROL
  // The valid bits and the line parity are reset and lie outside the mutated process.
  always_comb begin
    assert (gold.valid0_q == gate.valid0_q);
    assert (gold.valid1_q == gate.valid1_q);
    assert (gold.valid2_q == gate.valid2_q);
    assert (gold.parity_q == gate.parity_q);
  end

  // EQUAL DATA BEHIND A SAMPLE
  // The data registers of each step load in every cycle of their phase, with or without a
  // sample, and have no reset, so the copies agree only where the valid bit of the step is
  // set. The products
  // of beams 2 and 3 and the mixed beams 0 and 1 are loaded in the second cycle and are
  // compared in the tick cycle that follows.
  always_comb begin
    if (gold.valid0_q) begin
      assert (gold.tag0_q == gate.tag0_q);
      assert (gold.beam0_q == gate.beam0_q);
      assert (gold.gain_lo_q == gate.gain_lo_q);
      assert (gold.gain_hi_q == gate.gain_hi_q);
      assert (gold.fraction_q == gate.fraction_q);
    end
    if (gold.valid1_q) begin
      assert (gold.parity1_q == gate.parity1_q);
      assert (gold.tag1_q == gate.tag1_q);
      assert (gold.beam1_q == gate.beam1_q);
      assert (gold.gain1_q == gate.gain1_q);
    end
    if (gold.valid2_q) begin
      assert (gold.parity2_q == gate.parity2_q);
      assert (gold.tag2_q == gate.tag2_q);
      for (int k = 0; k < 2; k++) assert (gold.gained_lo_q[k] == gate.gained_lo_q[k]);
      if (!tick_q) assert (gold.valid1_q);
    end
    if (gold.valid2_q && tick_q) begin
      for (int k = 0; k < 2; k++) assert (gold.gained_hi_q[k] == gate.gained_hi_q[k]);
      for (int c = 0; c < 4; c++) assert (gold.mixed_lo_q[c] == gate.mixed_lo_q[c]);
    end
  end

  // EQUAL OUTPUTS
  // Stage 1 reads the parity, the tag and the data only with mix_valid_o.
  always_comb begin
    assert (gold_valid == gate_valid);
    if (gold_valid) begin
      assert (gold_parity == gate_parity);
      assert (gold_tag == gate_tag);
      for (int c = 0; c < NUM_CHANNELS; c++) assert (gold_data[c] == gate_data[c]);
    end
  end

endmodule
