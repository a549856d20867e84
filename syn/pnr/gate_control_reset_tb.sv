// Reset from unknown state on the 16-channel control block netlist, with every output checked.
`timescale 1ns / 1ps
module gate_control_reset_tb;

  // Port widths of the flattened netlist at 16 channels. gate.sh fails on any width
  // mismatch that Icarus reports, so a changed type cannot leave bits unconnected.
  localparam int NUM_CHANNELS = 16;
  localparam int NUM_SLOTS = 4;
  localparam int NUM_BANKS = 2;
  localparam int PERIOD_W = 32;
  localparam int DESC_W = 502;
  localparam int STATUS_W = 27;
  localparam int POINT_W = 32;
  localparam int TABLE_W = 64 * 16;  // apodization or gain table
  localparam int BANK_REGS_W = 57;
  localparam int COEF_W = 256;
  localparam int SAMPLE_W = 12;
  localparam int NUM_OUTPUTS = 24;
  localparam int RESET_CYCLES = 8;
  localparam int MAX_W = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #8 clk = ~clk;

  // TIME BASE
  // It stays at zero in reset and then runs as the ingest unit's, with a tick in every
  // other cycle, so that the sequencer and the self-test count sample periods.
  logic tick = 1'b0;
  logic started = 1'b0;
  logic [PERIOD_W-1:0] period = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick <= 1'b0;
      started <= 1'b0;
      period <= '0;
    end else begin
      tick <= !tick;
      if (tick) started <= 1'b1;
      if (!tick && started) period <= period + 1'b1;
    end
  end

  // INPUTS
  logic post_en = 1'b1;

  // OUTPUTS
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic [NUM_SLOTS-1:0] slot_valid;
  logic [NUM_SLOTS*DESC_W-1:0] desc;
  logic [NUM_SLOTS*NUM_CHANNELS-1:0] dead_mask;
  logic [NUM_SLOTS*STATUS_W-1:0] status;
  logic admit_valid;
  logic [1:0] admit_slot;
  logic refuse_drop;
  logic [NUM_BANKS*NUM_CHANNELS*POINT_W-1:0] elem;
  logic [NUM_BANKS*TABLE_W-1:0] apod;
  logic [NUM_BANKS*TABLE_W-1:0] gain;
  logic [NUM_BANKS*BANK_REGS_W-1:0] bank_regs;
  logic [COEF_W-1:0] coef;
  logic [NUM_CHANNELS*SAMPLE_W-1:0] lane_offset;
  logic [NUM_CHANNELS-1:0] live_dead_mask;
  logic test_pattern_en;
  logic [5:0] cas_k;
  logic cas_enable;
  logic irq;
  logic echo_valid;
  logic [NUM_CHANNELS*SAMPLE_W-1:0] echo_sample;
  logic selftest_release;

  lbf_control_netlist u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .tb_i              ({tick, period}),
      .paddr_i           (18'd0),
      .psel_i            (1'b0),
      .penable_i         (1'b0),
      .pwrite_i          (1'b0),
      .pwdata_i          (32'd0),
      .pstrb_i           (4'd0),
      .pprot_i           (3'd0),
      .pready_o          (pready),
      .prdata_o          (prdata),
      .pslverr_o         (pslverr),
      .tx_fire_i         (1'b0),
      .tx_line_i         (8'd0),
      .slot_valid_o      (slot_valid),
      .desc_o            (desc),
      .dead_mask_o       (dead_mask),
      .status_o          (status),
      .admit_valid_o     (admit_valid),
      .admit_slot_o      (admit_slot),
      .refuse_drop_o     (refuse_drop),
      .line_done_valid_i (1'b0),
      .line_done_slot_i  (2'd0),
      .overrun_drop_i    (1'b0),
      .packer_idle_i     (1'b1),
      .elem_o            (elem),
      .apod_o            (apod),
      .gain_o            (gain),
      .bank_regs_o       (bank_regs),
      .coef_req_valid_i  (1'b0),
      .coef_req_bank_i   (1'b0),
      .coef_req_bin_i    (7'd0),
      .coef_o            (coef),
      .lane_offset_o     (lane_offset),
      .live_dead_mask_o  (live_dead_mask),
      .test_pattern_en_o (test_pattern_en),
      .strobe_error_i    (1'b0),
      .ramp_fail_i       ({NUM_CHANNELS{1'b0}}),
      .ramp_errors_i     ({NUM_CHANNELS{16'd0}}),
      .fe_status_valid_i (1'b0),
      .fe_status_slot_i  (2'd0),
      .fe_status_i       ({STATUS_W{1'b0}}),
      .cas_k_o           (cas_k),
      .cas_enable_o      (cas_enable),
      .cas_status_valid_i(1'b0),
      .cas_status_slot_i (2'd0),
      .cas_status_i      (3'd0),
      .cas_late_i        (1'b0),
      .cas_mismatch_i    (1'b0),
      .cas_stale_i       (1'b0),
      .cas_overflow_i    (1'b0),
      .irq_o             (irq),
      .post_en_i         (post_en),
      .echo_valid_o      (echo_valid),
      .echo_sample_o     (echo_sample),
      .sig_valid_i       (1'b0),
      .sig_data_i        (64'd0),
      .selftest_release_o(selftest_release)
  );

  // CHECKS
  string names[NUM_OUTPUTS];
  int first_bad[NUM_OUTPUTS];
  int bad_bits[NUM_OUTPUTS];
  int lowest_bad[NUM_OUTPUTS];
  int last_bits[NUM_OUTPUTS];
  int cycles;

  function automatic int count_unknown(input logic [MAX_W-1:0] value);
    int count = 0;
    for (int i = 0; i < MAX_W; i++) if ($isunknown(value[i])) count++;
    return count;
  endfunction

  function automatic int lowest_unknown(input logic [MAX_W-1:0] value);
    for (int i = 0; i < MAX_W; i++) if ($isunknown(value[i])) return i;
    return -1;
  endfunction

  task automatic check(input int index, input string name, input int cycle,
                       input logic [MAX_W-1:0] value);
    names[index] = name;
    if (cycle == cycles - 1) last_bits[index] = count_unknown(value);
    if (first_bad[index] >= 0 || !$isunknown(value)) return;
    first_bad[index]  = cycle;
    bad_bits[index]   = count_unknown(value);
    lowest_bad[index] = lowest_unknown(value);
    $display("cycle %0d: %s has %0d unknown bits, the lowest bit %0d", cycle, name,
             bad_bits[index], lowest_bad[index]);
  endtask

  initial begin
    int failed;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 1000;
    if ($test$plusargs("post_off")) post_en = 1'b0;
    for (int i = 0; i < NUM_OUTPUTS; i++) first_bad[i] = -1;

    // RESET
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      check(0, "pready_o", cycle, pready);
      check(1, "prdata_o", cycle, prdata);
      check(2, "pslverr_o", cycle, pslverr);
      check(3, "slot_valid_o", cycle, slot_valid);
      check(4, "desc_o", cycle, desc);
      check(5, "dead_mask_o", cycle, dead_mask);
      check(6, "status_o", cycle, status);
      check(7, "admit_valid_o", cycle, admit_valid);
      check(8, "admit_slot_o", cycle, admit_slot);
      check(9, "refuse_drop_o", cycle, refuse_drop);
      check(10, "elem_o", cycle, elem);
      check(11, "apod_o", cycle, apod);
      check(12, "gain_o", cycle, gain);
      check(13, "bank_regs_o", cycle, bank_regs);
      check(14, "coef_o", cycle, coef);
      check(15, "lane_offset_o", cycle, lane_offset);
      check(16, "live_dead_mask_o", cycle, live_dead_mask);
      check(17, "test_pattern_en_o", cycle, test_pattern_en);
      check(18, "cas_k_o", cycle, cas_k);
      check(19, "cas_enable_o", cycle, cas_enable);
      check(20, "irq_o", cycle, irq);
      check(21, "echo_valid_o", cycle, echo_valid);
      check(22, "echo_sample_o", cycle, echo_sample);
      check(23, "selftest_release_o", cycle, selftest_release);
    end

    // REPORT
    failed = 0;
    for (int i = 0; i < NUM_OUTPUTS; i++) begin
      if (first_bad[i] >= 0) begin
        $display(
            "%s: unknown from cycle %0d (%0d bits, the lowest bit %0d), %0d bits in the last cycle",
            names[i], first_bad[i], bad_bits[i], lowest_bad[i], last_bits[i]);
        failed++;
      end else begin
        $display("%s: known", names[i]);
      end
    end
    $display("%0d cycles after reset, post_en_i %0d", cycles, post_en);
    if (failed == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d outputs unknown after reset", failed);
    $finish;
  end

endmodule
