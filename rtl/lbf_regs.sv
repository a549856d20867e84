// APB4 slave with the control and status registers, counters and interrupts.
`include "lbf_assert.svh"

module lbf_regs
  import lbf_pkg::*;
  import lbf_control_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    output logic pready_o,
    output logic [31:0] prdata_o,
    output logic pslverr_o,

    // shadow access
    output logic shadow_req_o,
    output logic shadow_write_o,
    output logic [SHADOW_WORD_W-1:0] shadow_word_o,
    output logic [31:0] shadow_wdata_o,
    output logic [3:0] shadow_strb_o,
    input logic shadow_done_i,
    input logic shadow_err_i,
    input logic [31:0] shadow_rdata_i,

    // control
    output logic freeze_req_o,
    output logic commit_req_o,
    output logic selftest_req_o,
    output logic test_pattern_en_o,
    output logic [31:0] crc_expected_o,
    output logic signed [SAMPLE_W-1:0] lane_offset_o[NUM_CHANNELS],
    output logic [NUM_CHANNELS-1:0] live_dead_mask_o,
    output logic [CAS_K_W-1:0] cas_k_o,
    output logic cas_enable_o,
    input logic line_busy_i,

    // status
    input logic frozen_i,
    input logic freezing_i,
    input logic shadow_busy_i,
    input logic commit_pending_i,
    input logic commit_armed_i,
    input logic bank_valid_i,
    input logic active_bank_i,
    input logic [GEN_W-1:0] generation_i,
    input logic [31:0] crc_computed_i,
    input logic [LINE_INDEX_W-1:0] last_drop_i,

    // events
    input logic fire_refused_i,
    input logic fire_dropped_i,
    input logic overrun_drop_i,
    input logic crc_fail_i,
    input logic commit_abort_i,
    input logic commit_done_i,
    input logic frozen_event_i,
    input logic line_status_valid_i,
    input lbf_line_status_t line_status_i,
    input logic strobe_error_i,
    input logic [NUM_CHANNELS-1:0] ramp_fail_i,
    input logic [15:0] ramp_errors_i[NUM_CHANNELS],
    input logic cas_late_i,
    input logic cas_mismatch_i,
    input logic cas_stale_i,
    input logic cas_overflow_i,
    input logic [4:0] selftest_status_i,
    input logic [31:0] selftest_signature_i,
    input logic selftest_done_i,

    output logic irq_o
);

  localparam int unsigned MASK_WORDS = (NUM_CHANNELS + 31) / 32;
  localparam int unsigned MASK_INDEX_W = MASK_WORDS > 1 ? $clog2(MASK_WORDS) : 1;
  localparam int unsigned LANE_INDEX_W = $clog2(NUM_CHANNELS);
  localparam int unsigned REGION_W = 2;  // top address bits that select a region
  localparam int unsigned ENABLE_LANE = CASCADE_ENABLE / 8;  // byte lane of the partner enable
  localparam lbf_params_reg_t PARAMS_VALUE = '{
      slots: PARAMS_SLOTS_W'(NUM_SLOTS),
      channels: PARAMS_CHANNELS_W'(NUM_CHANNELS)
  };

  // APB TRANSFER
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;
  logic shadow_pending_q;
  logic access;
  logic start;
  logic complete;
  logic region_ctrl;
  logic region_shadow;
  logic [REG_WORD_W-1:0] word;
  logic [31:0] byte_mask;

  assign access = psel_i && penable_i;
  assign start = access && !pready_q && !shadow_pending_q;
  assign complete = access && pready_q;
  assign region_ctrl = paddr_i[APB_ADDR_W-1-:REGION_W] == '0;
  assign region_shadow = paddr_i[APB_ADDR_W-1-:REGION_W] == SHADOW_BASE[APB_ADDR_W-1-:REGION_W];
  assign word = paddr_i[REG_WORD_W+1:2];
  assign byte_mask = {{8{pstrb_i[3]}}, {8{pstrb_i[2]}}, {8{pstrb_i[1]}}, {8{pstrb_i[0]}}};

  assign shadow_req_o = start && region_shadow;
  assign shadow_write_o = pwrite_i;
  assign shadow_word_o = paddr_i[SHADOW_WORD_W+1:2];
  assign shadow_wdata_o = pwdata_i;
  assign shadow_strb_o = pstrb_i;

  // REGISTER STATE
  logic freeze_q;
  logic test_pattern_q;
  logic commit_req_q;
  logic selftest_req_q;
  logic strobe_err_q;
  logic [31:0] crc_expected_q;
  lbf_irq_t irq_raw_q;
  lbf_irq_t irq_enable_q;
  logic irq_q;
  logic [31:0] fire_refused_q;
  logic [31:0] fire_dropped_q;
  logic [31:0] lines_dropped_q;
  logic [31:0] masked_taps_q;
  logic [31:0] tracking_faults_q;
  logic [NUM_CHANNELS-1:0] dead_mask_q;
  logic signed [SAMPLE_W-1:0] lane_offset_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] ramp_fail_q;
  logic [CAS_K_W-1:0] cas_k_q;
  logic cas_enable_q;
  logic [31:0] cas_late_q;
  logic [31:0] cas_mismatch_q;
  logic [31:0] cas_stale_q;
  logic [31:0] cas_overflow_q;

  // ADDRESS DECODE
  logic [REG_WORD_W-1:0] mask_rel;
  logic [REG_WORD_W-1:0] lane_rel;
  logic [REG_WORD_W-1:0] fail_rel;
  logic [REG_WORD_W-1:0] errors_rel;
  logic is_mask;
  logic is_lane;
  logic is_fail;
  logic is_errors;
  logic [MASK_INDEX_W-1:0] mask_index;
  logic [LANE_INDEX_W-1:0] lane_index;
  logic [MASK_INDEX_W-1:0] fail_index;
  logic [LANE_INDEX_W-1:0] errors_index;
  logic [MASK_WORDS*32-1:0] dead_mask_padded;
  logic [MASK_WORDS*32-1:0] ramp_fail_padded;

  assign mask_rel = word - REG_DEAD_MASK;
  assign lane_rel = word - REG_LANE_OFFSET;
  assign fail_rel = word - REG_RAMP_FAIL;
  assign errors_rel = word - REG_RAMP_ERRORS;
  assign is_mask = word >= REG_DEAD_MASK && mask_rel < REG_WORD_W'(MASK_WORDS);
  assign is_lane = word >= REG_LANE_OFFSET && lane_rel < REG_WORD_W'(NUM_CHANNELS);
  assign is_fail = word >= REG_RAMP_FAIL && fail_rel < REG_WORD_W'(MASK_WORDS);
  assign is_errors = word >= REG_RAMP_ERRORS && errors_rel < REG_WORD_W'(NUM_CHANNELS);
  assign mask_index = mask_rel[MASK_INDEX_W-1:0];
  assign lane_index = lane_rel[LANE_INDEX_W-1:0];
  assign fail_index = fail_rel[MASK_INDEX_W-1:0];
  assign errors_index = errors_rel[LANE_INDEX_W-1:0];
  assign dead_mask_padded = (MASK_WORDS * 32)'(dead_mask_q);
  assign ramp_fail_padded = (MASK_WORDS * 32)'(ramp_fail_i);

  // WRITE DATA FIELDS
  lbf_ctrl_reg_t ctrl_written;
  lbf_cascade_reg_t cascade_written;
  logic [CAS_K_W-1:0] cas_k_written;

  assign ctrl_written = lbf_ctrl_reg_t'(pwdata_i[$bits(lbf_ctrl_reg_t)-1:0]);
  assign cascade_written = lbf_cascade_reg_t'(pwdata_i[$bits(lbf_cascade_reg_t)-1:0]);
  assign cas_k_written = pstrb_i[0] ? cascade_written.k : cas_k_q;

  logic unused_cascade_reserved;
  assign unused_cascade_reserved = ^cascade_written.reserved;

  logic reg_mapped;
  logic reg_writable;
  logic [31:0] reg_rdata;
  lbf_status_reg_t status;
  lbf_ctrl_reg_t ctrl;
  lbf_cascade_reg_t cascade;

  assign status = '{
          freezing: freezing_i,
          strobe_err: strobe_err_q,
          active_bank: active_bank_i,
          bank_valid: bank_valid_i,
          commit_armed: commit_armed_i,
          commit_pending: commit_pending_i,
          shadow_busy: shadow_busy_i,
          frozen: frozen_i
      };
  assign ctrl = '{test_pattern: test_pattern_q, selftest: 1'b0, commit: 1'b0, freeze: freeze_q};
  assign cascade = '{enable: cas_enable_q, reserved: '0, k: cas_k_q};

  always_comb begin
    reg_mapped   = region_ctrl;
    reg_writable = 1'b1;
    reg_rdata    = '0;
    unique case (word)
      REG_ID: begin
        reg_rdata = ID_VALUE;
        reg_writable = 1'b0;
      end
      REG_PARAMS: begin
        reg_rdata = 32'(PARAMS_VALUE);
        reg_writable = 1'b0;
      end
      REG_CTRL: reg_rdata = 32'(ctrl);
      REG_STATUS: reg_rdata = 32'(status);
      REG_GENERATION: begin
        reg_rdata = 32'(generation_i);
        reg_writable = 1'b0;
      end
      REG_CRC_EXPECTED: reg_rdata = crc_expected_q;
      REG_CRC_COMPUTED: begin
        reg_rdata = crc_computed_i;
        reg_writable = 1'b0;
      end
      REG_LAST_DROP: begin
        reg_rdata = 32'(last_drop_i);
        reg_writable = 1'b0;
      end
      REG_IRQ_RAW: reg_rdata = 32'(irq_raw_q);
      REG_IRQ_ENABLE: reg_rdata = 32'(irq_enable_q);
      REG_IRQ_STATUS: begin
        reg_rdata = 32'(irq_raw_q & irq_enable_q);
        reg_writable = 1'b0;
      end
      REG_FIRE_REFUSED: reg_rdata = fire_refused_q;
      REG_FIRE_DROPPED: reg_rdata = fire_dropped_q;
      REG_LINES_DROPPED: reg_rdata = lines_dropped_q;
      REG_MASKED_TAPS: reg_rdata = masked_taps_q;
      REG_TRACKING_FAULTS: reg_rdata = tracking_faults_q;
      REG_CASCADE: begin
        reg_rdata = 32'(cascade);
        reg_writable = !line_busy_i && cas_k_written <= CAS_K_W'(CAS_K_MAX);
      end
      REG_CAS_LATE: reg_rdata = cas_late_q;
      REG_CAS_MISMATCH: reg_rdata = cas_mismatch_q;
      REG_CAS_STALE: reg_rdata = cas_stale_q;
      REG_CAS_OVERFLOW: reg_rdata = cas_overflow_q;
      REG_SELFTEST_STATUS: begin
        reg_rdata = 32'(selftest_status_i);
        reg_writable = 1'b0;
      end
      REG_SELFTEST_SIGNATURE: begin
        reg_rdata = selftest_signature_i;
        reg_writable = 1'b0;
      end
      default: begin
        if (is_mask) begin
          reg_rdata = dead_mask_padded[32*mask_index+:32];
        end else if (is_lane) begin
          reg_rdata = 32'(lane_offset_q[lane_index]);
        end else if (is_fail) begin
          reg_rdata = ramp_fail_padded[32*fail_index+:32];
          reg_writable = 1'b0;
        end else if (is_errors) begin
          reg_rdata = 32'(ramp_errors_i[errors_index]);
          reg_writable = 1'b0;
        end else begin
          reg_mapped = 1'b0;
        end
      end
    endcase
  end

  // RESPONSE
  logic reg_error;

  assign reg_error = !reg_mapped || (pwrite_i && !reg_writable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
      shadow_pending_q <= 1'b0;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      if (start && region_shadow) begin
        shadow_pending_q <= 1'b1;
      end else if (start) begin
        pready_q  <= 1'b1;
        pslverr_q <= reg_error;
        prdata_q  <= (pwrite_i || reg_error) ? '0 : reg_rdata;
      end
      if (shadow_pending_q && shadow_done_i) begin
        shadow_pending_q <= 1'b0;
        pready_q <= 1'b1;
        pslverr_q <= shadow_err_i;
        prdata_q <= (pwrite_i || shadow_err_i) ? '0 : shadow_rdata_i;
      end
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // REGISTER WRITES
  logic reg_write;
  logic any_strobe;

  assign reg_write  = complete && pwrite_i && region_ctrl && !pslverr_q;
  assign any_strobe = |pstrb_i;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Only the addressed mask word takes the write.
  logic [NUM_CHANNELS-1:0] dead_mask_written;

  always_comb begin
    dead_mask_written = dead_mask_q;
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      if (mask_index == MASK_INDEX_W'(lane / 32) && byte_mask[lane%32]) begin
        dead_mask_written[lane] = pwdata_i[lane%32];
      end
    end
  end

  function automatic logic [31:0] count(logic [31:0] value, logic clear, logic [31:0] increment);
    logic [32:0] sum;
    sum = {1'b0, clear ? 32'd0 : value} + {1'b0, increment};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // CONTROL AND CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_q <= 1'b0;
      test_pattern_q <= 1'b0;
      commit_req_q <= 1'b0;
      selftest_req_q <= 1'b0;
      crc_expected_q <= '0;
      irq_enable_q <= '0;
      dead_mask_q <= '0;
      lane_offset_q <= '{default: '0};
      cas_k_q <= '0;
      cas_enable_q <= 1'b0;
    end else begin
      commit_req_q   <= reg_write && word == REG_CTRL && pstrb_i[0] && ctrl_written.commit;
      selftest_req_q <= reg_write && word == REG_CTRL && pstrb_i[0] && ctrl_written.selftest;
      if (reg_write) begin
        if (word == REG_CTRL && pstrb_i[0]) begin
          freeze_q <= ctrl_written.freeze;
          test_pattern_q <= ctrl_written.test_pattern;
        end
        if (word == REG_CRC_EXPECTED) begin
          crc_expected_q <= merge(crc_expected_q, pwdata_i, byte_mask);
        end
        if (word == REG_IRQ_ENABLE) begin
          irq_enable_q <= lbf_irq_t'(merge(32'(irq_enable_q), pwdata_i, byte_mask));
        end
        if (is_mask) begin
          dead_mask_q <= dead_mask_written;
        end
        if (is_lane) begin
          lane_offset_q[lane_index] <=
              SAMPLE_W'(merge(32'(lane_offset_q[lane_index]), pwdata_i, byte_mask));
        end
        if (word == REG_CASCADE) begin
          if (pstrb_i[0]) cas_k_q <= cascade_written.k;
          if (pstrb_i[ENABLE_LANE]) cas_enable_q <= cascade_written.enable;
        end
      end
    end
  end

  assign freeze_req_o = freeze_q;
  assign commit_req_o = commit_req_q;
  assign selftest_req_o = selftest_req_q;
  assign test_pattern_en_o = test_pattern_q;
  assign crc_expected_o = crc_expected_q;
  assign lane_offset_o = lane_offset_q;
  assign live_dead_mask_o = dead_mask_q;
  assign cas_k_o = cas_k_q;
  assign cas_enable_o = cas_enable_q;

  // COUNTERS
  logic clear_refused;
  logic clear_dropped;
  logic clear_lines;
  logic clear_masked;
  logic clear_faults;
  logic [31:0] masked_increment;
  logic fault_event;

  assign clear_refused = reg_write && word == REG_FIRE_REFUSED && any_strobe;
  assign clear_dropped = reg_write && word == REG_FIRE_DROPPED && any_strobe;
  assign clear_lines = reg_write && word == REG_LINES_DROPPED && any_strobe;
  assign clear_masked = reg_write && word == REG_MASKED_TAPS && any_strobe;
  assign clear_faults = reg_write && word == REG_TRACKING_FAULTS && any_strobe;
  assign masked_increment = line_status_valid_i ? 32'(line_status_i.masked_taps) : '0;
  assign fault_event = line_status_valid_i && line_status_i.trk_fault;

  // The front end never sets the cascade bits, which come with the cascade events below.
  logic unused_cascade_bits;
  assign unused_cascade_bits = ^{line_status_i.cascade_late, line_status_i.cascade_mismatch,
                                 line_status_i.cascade_overflow};

  logic clear_cas_late;
  logic clear_cas_mismatch;
  logic clear_cas_stale;
  logic clear_cas_overflow;
  logic cascade_event;

  assign clear_cas_late = reg_write && word == REG_CAS_LATE && any_strobe;
  assign clear_cas_mismatch = reg_write && word == REG_CAS_MISMATCH && any_strobe;
  assign clear_cas_stale = reg_write && word == REG_CAS_STALE && any_strobe;
  assign clear_cas_overflow = reg_write && word == REG_CAS_OVERFLOW && any_strobe;
  assign cascade_event = cas_late_i || cas_mismatch_i || cas_stale_i || cas_overflow_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_refused_q <= '0;
      fire_dropped_q <= '0;
      lines_dropped_q <= '0;
      masked_taps_q <= '0;
      tracking_faults_q <= '0;
      cas_late_q <= '0;
      cas_mismatch_q <= '0;
      cas_stale_q <= '0;
      cas_overflow_q <= '0;
    end else begin
      fire_refused_q <= count(fire_refused_q, clear_refused, 32'(fire_refused_i));
      fire_dropped_q <= count(fire_dropped_q, clear_dropped, 32'(fire_dropped_i));
      lines_dropped_q <= count(lines_dropped_q, clear_lines, 32'(overrun_drop_i));
      masked_taps_q <= count(masked_taps_q, clear_masked, masked_increment);
      tracking_faults_q <= count(tracking_faults_q, clear_faults, 32'(fault_event));
      cas_late_q <= count(cas_late_q, clear_cas_late, 32'(cas_late_i));
      cas_mismatch_q <= count(cas_mismatch_q, clear_cas_mismatch, 32'(cas_mismatch_i));
      cas_stale_q <= count(cas_stale_q, clear_cas_stale, 32'(cas_stale_i));
      cas_overflow_q <= count(cas_overflow_q, clear_cas_overflow, 32'(cas_overflow_i));
    end
  end

  // INTERRUPTS
  lbf_irq_t irq_set;
  lbf_irq_t irq_clear;
  lbf_status_reg_t status_written;
  logic strobe_err_clear;

  assign irq_set = '{
          selftest_done: selftest_done_i,
          cascade: cascade_event,
          tracking_fault: fault_event,
          ramp_fail: |(ramp_fail_i & ~ramp_fail_q),
          strobe_err: strobe_error_i,
          frozen: frozen_event_i,
          commit_done: commit_done_i,
          commit_abort: commit_abort_i,
          crc_fail: crc_fail_i,
          overrun: overrun_drop_i,
          line_drop: fire_dropped_i
      };
  assign irq_clear = (reg_write && word == REG_IRQ_RAW) ? lbf_irq_t'(pwdata_i & byte_mask) : '0;
  assign status_written = lbf_status_reg_t'(pwdata_i[$bits(lbf_status_reg_t)-1:0]);
  assign strobe_err_clear = reg_write && word == REG_STATUS && pstrb_i[0] &&
      status_written.strobe_err;

  // Only STROBE_ERR of STATUS is writable.
  logic unused_status_written;
  assign unused_status_written = ^{status_written.freezing, status_written.active_bank,
                                   status_written.bank_valid, status_written.commit_armed,
                                   status_written.commit_pending, status_written.shadow_busy,
                                   status_written.frozen};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_raw_q <= '0;
      irq_q <= 1'b0;
      strobe_err_q <= 1'b0;
      ramp_fail_q <= '0;
    end else begin
      irq_raw_q <= (irq_raw_q & ~irq_clear) | irq_set;
      irq_q <= |(irq_raw_q & irq_enable_q);
      strobe_err_q <= (strobe_err_q && !strobe_err_clear) || strobe_error_i;
      ramp_fail_q <= ramp_fail_i;
    end
  end

  assign irq_o = irq_q;

  // ASSERTIONS
  `LBF_ASSERT(pready_one_cycle, pready_q |=> !pready_q)
  `LBF_ASSERT(shadow_done_when_pending, shadow_done_i |-> shadow_pending_q)
  `LBF_ASSERT(pready_in_access, pready_q |-> access)
  `LBF_ASSERT(apb_stable, (access && !pready_q) |=> $stable(paddr_i) && $stable(pwrite_i))
  `LBF_ASSERT_KNOWN(pready_known, pready_o)
  `LBF_ASSERT_KNOWN(irq_known, irq_o)

endmodule
