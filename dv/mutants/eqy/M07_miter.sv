// Miter of the line sequencer and its copy with mutant M07, on free inputs.
module lbf_lineseq_miter
  import lbf_pkg::*;
  import lbf_control_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb,
    input logic tx_fire,
    input logic [LINE_INDEX_W-1:0] tx_line,
    input logic freeze_req,
    input logic fire_bank,
    input logic [GEN_W-1:0] fire_generation,
    input logic fire_bank_valid,
    input lbf_bank_regs_t [NUM_BANKS-1:0] bank_regs,
    input logic [NUM_CHANNELS-1:0] live_dead_mask,
    input logic [ROW_W-1:0] scan_rdata,
    input logic line_done_valid,
    input logic [SLOT_W-1:0] line_done_slot,
    input logic packer_idle,
    input logic fe_status_valid,
    input logic [SLOT_W-1:0] fe_status_slot,
    input lbf_line_status_t fe_status,
    input logic cas_status_valid,
    input logic [SLOT_W-1:0] cas_status_slot,
    input lbf_cas_status_t cas_status,
    input logic selftest_hold,
    input logic selftest_admit,
    input lbf_desc_t selftest_desc,
    input logic selftest_release
);

  // RESET AT THE START
  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  lbf_bank_regs_t bank_regs_array[NUM_BANKS];

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) bank_regs_array[b] = bank_regs[b];
  end

  // ORIGINAL AND MUTANT
  typedef struct packed {
    logic eval_busy;
    logic slots_empty;
    logic [NUM_BANKS-1:0] bank_in_use;
    logic scan_req;
    logic scan_bank;
    logic [ROW_INDEX_W-1:0] scan_row;
    logic [NUM_SLOTS-1:0] slot_valid;
    logic admit_valid;
    logic [SLOT_W-1:0] admit_slot;
    logic refuse_drop;
    logic fire_refused;
    logic [LINE_INDEX_W-1:0] last_drop;
    logic frozen;
    logic freezing;
    logic frozen_event;
  } outputs_t;

  outputs_t gold_out, gate_out;
  lbf_desc_t gold_desc[NUM_SLOTS], gate_desc[NUM_SLOTS];
  logic [NUM_CHANNELS-1:0] gold_dead[NUM_SLOTS], gate_dead[NUM_SLOTS];
  lbf_line_status_t gold_status[NUM_SLOTS], gate_status[NUM_SLOTS];

  lbf_lineseq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) gold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tb_i              (tb),
      .tx_fire_i         (tx_fire),
      .tx_line_i         (tx_line),
      .freeze_req_i      (freeze_req),
      .fire_bank_i       (fire_bank),
      .fire_generation_i (fire_generation),
      .fire_bank_valid_i (fire_bank_valid),
      .bank_regs_i       (bank_regs_array),
      .live_dead_mask_i  (live_dead_mask),
      .eval_busy_o       (gold_out.eval_busy),
      .slots_empty_o     (gold_out.slots_empty),
      .bank_in_use_o     (gold_out.bank_in_use),
      .scan_req_o        (gold_out.scan_req),
      .scan_bank_o       (gold_out.scan_bank),
      .scan_row_o        (gold_out.scan_row),
      .scan_rdata_i      (scan_rdata),
      .slot_valid_o      (gold_out.slot_valid),
      .desc_o            (gold_desc),
      .dead_mask_o       (gold_dead),
      .status_o          (gold_status),
      .admit_valid_o     (gold_out.admit_valid),
      .admit_slot_o      (gold_out.admit_slot),
      .refuse_drop_o     (gold_out.refuse_drop),
      .line_done_valid_i (line_done_valid),
      .line_done_slot_i  (line_done_slot),
      .packer_idle_i     (packer_idle),
      .fe_status_valid_i (fe_status_valid),
      .fe_status_slot_i  (fe_status_slot),
      .fe_status_i       (fe_status),
      .cas_status_valid_i(cas_status_valid),
      .cas_status_slot_i (cas_status_slot),
      .cas_status_i      (cas_status),
      .fire_refused_o    (gold_out.fire_refused),
      .last_drop_o       (gold_out.last_drop),
      .frozen_o          (gold_out.frozen),
      .freezing_o        (gold_out.freezing),
      .frozen_event_o    (gold_out.frozen_event),
      .selftest_hold_i   (selftest_hold),
      .selftest_admit_i  (selftest_admit),
      .selftest_desc_i   (selftest_desc),
      .selftest_release_i(selftest_release)
  );

  lbf_lineseq_mutant #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tb_i              (tb),
      .tx_fire_i         (tx_fire),
      .tx_line_i         (tx_line),
      .freeze_req_i      (freeze_req),
      .fire_bank_i       (fire_bank),
      .fire_generation_i (fire_generation),
      .fire_bank_valid_i (fire_bank_valid),
      .bank_regs_i       (bank_regs_array),
      .live_dead_mask_i  (live_dead_mask),
      .eval_busy_o       (gate_out.eval_busy),
      .slots_empty_o     (gate_out.slots_empty),
      .bank_in_use_o     (gate_out.bank_in_use),
      .scan_req_o        (gate_out.scan_req),
      .scan_bank_o       (gate_out.scan_bank),
      .scan_row_o        (gate_out.scan_row),
      .scan_rdata_i      (scan_rdata),
      .slot_valid_o      (gate_out.slot_valid),
      .desc_o            (gate_desc),
      .dead_mask_o       (gate_dead),
      .status_o          (gate_status),
      .admit_valid_o     (gate_out.admit_valid),
      .admit_slot_o      (gate_out.admit_slot),
      .refuse_drop_o     (gate_out.refuse_drop),
      .line_done_valid_i (line_done_valid),
      .line_done_slot_i  (line_done_slot),
      .packer_idle_i     (packer_idle),
      .fe_status_valid_i (fe_status_valid),
      .fe_status_slot_i  (fe_status_slot),
      .fe_status_i       (fe_status),
      .cas_status_valid_i(cas_status_valid),
      .cas_status_slot_i (cas_status_slot),
      .cas_status_i      (cas_status),
      .fire_refused_o    (gate_out.fire_refused),
      .last_drop_o       (gate_out.last_drop),
      .frozen_o          (gate_out.frozen),
      .freezing_o        (gate_out.freezing),
      .frozen_event_o    (gate_out.frozen_event),
      .selftest_hold_i   (selftest_hold),
      .selftest_admit_i  (selftest_admit),
      .selftest_desc_i   (selftest_desc),
      .selftest_release_i(selftest_release)
  );

  // COMMON START
  // The registers without reset other than the scan entry rows start equal in both copies.
  // The rows start free, because every evaluation loads all four before it reads them.
  always_comb begin
    if (!started_q) begin
      assume (gold.entry_q == gate.entry_q);
      assume (gold.blocks_q == gate.blocks_q);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        assume (gold.desc_q[s] == gate.desc_q[s]);
        assume (gold.dead_mask_q[s] == gate.dead_mask_q[s]);
      end
    end
  end

  // INDUCTION STRENGTHENING
  // Row r of the scan entry arrives at the end of stage r + 2, so from stage r + 3 up to the
  // rules stage both copies hold the same row.
  always_comb begin
    for (int r = 0; r < SCAN_ROWS_PER_ENTRY; r++) begin
      if (gold.eval_q >= EVAL_W'(r + 3) && gold.eval_q <= EVAL_W'(SCAN_ROWS_PER_ENTRY + 2)) begin
        assert (gold.entry_rows_q[r] == gate.entry_rows_q[r]);
      end
    end
  end

  // EQUAL STATE
  always_comb begin
    assert (gold.freeze_q == gate.freeze_q);
    assert (gold.eval_q == gate.eval_q);
    assert (gold.line_q == gate.line_q);
    assert (gold.bank_q == gate.bank_q);
    assert (gold.generation_q == gate.generation_q);
    assert (gold.fire_period_q == gate.fire_period_q);
    assert (gold.since_q == gate.since_q);
    assert (gold.prev_period_q == gate.prev_period_q);
    assert (gold.prev_fe_end_q == gate.prev_fe_end_q);
    assert (gold.prev_be_span_q == gate.prev_be_span_q);
    assert (gold.diff_q == gate.diff_q);
    assert (gold.rules_ok_q == gate.rules_ok_q);
    assert (gold.entry_q == gate.entry_q);
    assert (gold.blocks_q == gate.blocks_q);
    assert (gold.slot_valid_q == gate.slot_valid_q);
    assert (gold.admit_valid_q == gate.admit_valid_q);
    assert (gold.admit_slot_q == gate.admit_slot_q);
    assert (gold.pending_q == gate.pending_q);
    assert (gold.last_drop_q == gate.last_drop_q);
    assert (gold.fire_refused_q == gate.fire_refused_q);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      assert (gold.desc_q[s] == gate.desc_q[s]);
      assert (gold.dead_mask_q[s] == gate.dead_mask_q[s]);
      assert (gold.status_q[s] == gate.status_q[s]);
    end
  end

  // EQUAL OUTPUTS
  always_comb begin
    assert (gold_out == gate_out);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      assert (gold_desc[s] == gate_desc[s]);
      assert (gold_dead[s] == gate_dead[s]);
      assert (gold_status[s] == gate_status[s]);
    end
  end

endmodule
