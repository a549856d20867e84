// Lawndale-BF receive beamformer top level.
module lbf_top
  import lbf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,

    // ADC lanes
    input logic adc_valid_i,
    input logic [ADC_W-1:0] adc_data_i[NUM_CHANNELS],

    // transmit sequencer
    input logic tx_fire_i,
    input logic [LINE_INDEX_W-1:0] tx_line_i,

    // APB4
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [31:0] prdata_o,
    output logic pslverr_o,

    // AXI4-Stream output
    output logic [AXIS_W-1:0] m_axis_tdata_o,
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic m_axis_tlast_o,
    output logic m_axis_tuser_o,

    // cascade
    input logic cas_valid_i,
    input logic cas_first_i,
    input logic [CAS_TAG_W-1:0] cas_tag_i,
    input logic [NUM_BEAMS-1:0][SUM_W-1:0] cas_sum_i,
    output logic cas_valid_o,
    output logic cas_first_o,
    output logic [CAS_TAG_W-1:0] cas_tag_o,
    output logic [NUM_BEAMS-1:0][SUM_W-1:0] cas_sum_o,

    // other
    output logic irq_o,
    input  logic post_en_i
);

  `include "lbf_assert.svh"

  if (NUM_CHANNELS % 8 != 0 || NUM_CHANNELS > MAX_CHANNELS) begin : gen_bad_size
    $error("NUM_CHANNELS must be a multiple of 8 and at most %0d", MAX_CHANNELS);
  end

  // RESET
  logic rst_n;

  lbf_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // SHARED STATE
  lbf_timebase_t tb;
  logic tick_next;
  logic [NUM_SLOTS-1:0] slot_valid;
  lbf_desc_t desc[NUM_SLOTS];
  logic [NUM_CHANNELS-1:0] dead_mask[NUM_SLOTS];
  lbf_line_status_t line_status[NUM_SLOTS];
  logic admit_valid;
  logic [SLOT_W-1:0] admit_slot;
  logic refuse_drop;
  lbf_point_t elem[NUM_BANKS][NUM_CHANNELS];
  logic [APOD_W-1:0] apod_table[NUM_BANKS][APOD_TABLE_LEN];
  logic [GAIN_W-1:0] gain_table[NUM_BANKS][GAIN_TABLE_LEN];
  lbf_bank_regs_t bank_regs[NUM_BANKS];
  logic signed [SAMPLE_W-1:0] lane_offset[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] live_dead_mask;
  logic test_pattern_en;

  // FRONT END STREAMS
  logic sample_valid;
  logic [PERIOD_W-1:0] sample_period;
  logic signed [SAMPLE_W-1:0] sample[NUM_CHANNELS];
  logic strobe_error;
  logic [NUM_CHANNELS-1:0] ramp_fail;
  logic [15:0] ramp_errors[NUM_CHANNELS];
  logic echo_valid;
  logic signed [SAMPLE_W-1:0] echo_sample[NUM_CHANNELS];

  logic dg_fill;
  logic dg_valid;
  lbf_tag_t dg_tag;
  logic [BASE_W-1:0] dg_base[NUM_CHANNELS];
  lbf_tap_sel_t dg_tap[NUM_CHANNELS][NUM_BEAMS];
  logic dg_trk_fault;

  logic ap_valid;
  lbf_tag_t ap_tag;
  logic [APOD_W-1:0] ap_weight[NUM_CHANNELS][NUM_BEAMS];
  logic [NUM_BEAMS-1:0] ap_active[NUM_CHANNELS];

  logic cb_valid;
  lbf_tag_t cb_tag;
  logic signed [SAMPLE_W-1:0] cb_window[NUM_CHANNELS][WINDOW_LEN];
  logic [NUM_CHANNELS-1:0] cb_miss;

  logic bf_valid;
  lbf_tag_t bf_tag;
  logic [NUM_BEAMS-1:0][SUM_W-1:0] bf_sum;
  logic fe_status_valid;
  logic [SLOT_W-1:0] fe_status_slot;
  lbf_line_status_t fe_status;

  // CASCADE STREAMS
  logic [CAS_K_W-1:0] cas_k;
  logic cas_enable;
  logic [CAS_K_W-1:0] grid_delay;
  logic cs_valid;
  lbf_tag_t cs_tag;
  logic [NUM_BEAMS-1:0][SUM_W-1:0] cs_sum;
  logic cas_status_valid;
  logic [SLOT_W-1:0] cas_status_slot;
  lbf_cas_status_t cas_status;
  logic cas_late;
  logic cas_mismatch;
  logic cas_stale;
  logic cas_overflow;

  // BACK END STREAMS
  logic fft_in_valid;
  lbf_blk_tag_t fft_in_tag;
  lbf_cplx_pair_t fft_in_data;
  logic spec_valid;
  lbf_blk_tag_t spec_tag;
  lbf_cplx_pair_t spec_data;
  logic filt_valid;
  lbf_blk_tag_t filt_tag;
  lbf_cplx_pair_t filt_data;
  logic nat_valid;
  lbf_blk_tag_t nat_tag;
  lbf_cplx_pair_t nat_data;
  logic ifft_valid;
  lbf_blk_tag_t ifft_tag;
  lbf_cplx_pair_t ifft_data;
  logic coef_req_valid;
  logic coef_req_bank;
  logic [BIN_W-1:0] coef_req_bin;
  lbf_coef_set_t coef;

  logic rf_valid;
  lbf_tag_t rf_tag;
  logic [NUM_BEAMS-1:0][RF_W-1:0] rf_beam;
  logic iq_valid;
  lbf_tag_t iq_tag;
  lbf_iq_t [NUM_BEAMS-1:0] iq;
  logic iq_sat;

  logic line_done_valid;
  logic [SLOT_W-1:0] line_done_slot;
  logic overrun_drop;
  logic packer_idle;
  logic sig_valid;
  logic [AXIS_W-1:0] sig_data;
  logic selftest_release;

  // CONTROL
  lbf_control #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_control (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .tb_i              (tb),
      .paddr_i           (paddr_i),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .pready_o          (pready_o),
      .prdata_o          (prdata_o),
      .pslverr_o         (pslverr_o),
      .tx_fire_i         (tx_fire_i),
      .tx_line_i         (tx_line_i),
      .slot_valid_o      (slot_valid),
      .desc_o            (desc),
      .dead_mask_o       (dead_mask),
      .status_o          (line_status),
      .admit_valid_o     (admit_valid),
      .admit_slot_o      (admit_slot),
      .refuse_drop_o     (refuse_drop),
      .line_done_valid_i (line_done_valid),
      .line_done_slot_i  (line_done_slot),
      .overrun_drop_i    (overrun_drop),
      .packer_idle_i     (packer_idle),
      .elem_o            (elem),
      .apod_o            (apod_table),
      .gain_o            (gain_table),
      .bank_regs_o       (bank_regs),
      .coef_req_valid_i  (coef_req_valid),
      .coef_req_bank_i   (coef_req_bank),
      .coef_req_bin_i    (coef_req_bin),
      .coef_o            (coef),
      .lane_offset_o     (lane_offset),
      .live_dead_mask_o  (live_dead_mask),
      .test_pattern_en_o (test_pattern_en),
      .strobe_error_i    (strobe_error),
      .ramp_fail_i       (ramp_fail),
      .ramp_errors_i     (ramp_errors),
      .fe_status_valid_i (fe_status_valid),
      .fe_status_slot_i  (fe_status_slot),
      .fe_status_i       (fe_status),
      .cas_k_o           (cas_k),
      .cas_enable_o      (cas_enable),
      .cas_status_valid_i(cas_status_valid),
      .cas_status_slot_i (cas_status_slot),
      .cas_status_i      (cas_status),
      .cas_late_i        (cas_late),
      .cas_mismatch_i    (cas_mismatch),
      .cas_stale_i       (cas_stale),
      .cas_overflow_i    (cas_overflow),
      .irq_o             (irq_o),
      .post_en_i         (post_en_i),
      .echo_valid_o      (echo_valid),
      .echo_sample_o     (echo_sample),
      .sig_valid_i       (sig_valid),
      .sig_data_i        (sig_data),
      .selftest_release_o(selftest_release)
  );

  // FRONT END
  lbf_ingest #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ingest (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .adc_valid_i      (adc_valid_i),
      .adc_data_i       (adc_data_i),
      .lane_offset_i    (lane_offset),
      .dead_mask_i      (live_dead_mask),
      .test_pattern_en_i(test_pattern_en),
      .echo_valid_i     (echo_valid),
      .echo_sample_i    (echo_sample),
      .tb_o             (tb),
      .tick_next_o      (tick_next),
      .sample_valid_o   (sample_valid),
      .sample_period_o  (sample_period),
      .sample_o         (sample),
      .strobe_error_o   (strobe_error),
      .ramp_fail_o      (ramp_fail),
      .ramp_errors_o    (ramp_errors)
  );

  lbf_delaygen #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_delaygen (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .tb_i          (tb),
      .tick_next_i   (tick_next),
      .slot_valid_i  (slot_valid),
      .desc_i        (desc),
      .admit_valid_i (admit_valid),
      .admit_slot_i  (admit_slot),
      .elem_i        (elem),
      .bank_regs_i   (bank_regs),
      .dg_fill_o     (dg_fill),
      .dg_valid_o    (dg_valid),
      .dg_tag_o      (dg_tag),
      .dg_base_o     (dg_base),
      .dg_tap_o      (dg_tap),
      .dg_trk_fault_o(dg_trk_fault)
  );

  lbf_apod #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_apod (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tb_i         (tb),
      .tick_next_i  (tick_next),
      .slot_valid_i (slot_valid),
      .desc_i       (desc),
      .dead_mask_i  (dead_mask),
      .admit_valid_i(admit_valid),
      .admit_slot_i (admit_slot),
      .elem_i       (elem),
      .apod_i       (apod_table),
      .bank_regs_i  (bank_regs),
      .ap_valid_o   (ap_valid),
      .ap_tag_o     (ap_tag),
      .ap_weight_o  (ap_weight),
      .ap_active_o  (ap_active)
  );

  lbf_chbuf #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_chbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .tb_i           (tb),
      .tick_next_i    (tick_next),
      .sample_valid_i (sample_valid),
      .sample_period_i(sample_period),
      .sample_i       (sample),
      .dg_fill_i      (dg_fill),
      .dg_valid_i     (dg_valid),
      .dg_tag_i       (dg_tag),
      .dg_base_i      (dg_base),
      .cb_valid_o     (cb_valid),
      .cb_tag_o       (cb_tag),
      .cb_window_o    (cb_window),
      .cb_miss_o      (cb_miss)
  );

  lbf_bfsum #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_bfsum (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .tb_i             (tb),
      .tick_next_i      (tick_next),
      .cb_valid_i       (cb_valid),
      .cb_tag_i         (cb_tag),
      .cb_window_i      (cb_window),
      .cb_miss_i        (cb_miss),
      .dg_valid_i       (dg_valid),
      .dg_tag_i         (dg_tag),
      .dg_tap_i         (dg_tap),
      .dg_trk_fault_i   (dg_trk_fault),
      .ap_valid_i       (ap_valid),
      .ap_tag_i         (ap_tag),
      .ap_weight_i      (ap_weight),
      .ap_active_i      (ap_active),
      .bf_valid_o       (bf_valid),
      .bf_tag_o         (bf_tag),
      .bf_sum_o         (bf_sum),
      .fe_status_valid_o(fe_status_valid),
      .fe_status_slot_o (fe_status_slot),
      .fe_status_o      (fe_status)
  );

  // CASCADE
  lbf_cascade u_cascade (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tb_i            (tb),
      .desc_i          (desc),
      .admit_valid_i   (admit_valid),
      .admit_slot_i    (admit_slot),
      .cas_k_i         (cas_k),
      .cas_enable_i    (cas_enable),
      .bf_valid_i      (bf_valid),
      .bf_tag_i        (bf_tag),
      .bf_sum_i        (bf_sum),
      .cas_valid_i     (cas_valid_i),
      .cas_first_i     (cas_first_i),
      .cas_tag_i       (cas_tag_i),
      .cas_sum_i       (cas_sum_i),
      .out_valid_o     (cs_valid),
      .out_tag_o       (cs_tag),
      .out_sum_o       (cs_sum),
      .cas_valid_o     (cas_valid_o),
      .cas_first_o     (cas_first_o),
      .cas_tag_o       (cas_tag_o),
      .cas_sum_o       (cas_sum_o),
      .status_valid_o  (cas_status_valid),
      .status_slot_o   (cas_status_slot),
      .status_o        (cas_status),
      .late_event_o    (cas_late),
      .mismatch_event_o(cas_mismatch),
      .stale_event_o   (cas_stale),
      .overflow_event_o(cas_overflow)
  );

  assign grid_delay = cas_k + CAS_K_W'(CAS_LEAD);

  // PULSE COMPRESSION
  lbf_ols_framer u_framer (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .tb_i        (tb),
      .slot_valid_i(slot_valid),
      .desc_i      (desc),
      .grid_delay_i(grid_delay),
      .bf_valid_i  (cs_valid),
      .bf_tag_i    (cs_tag),
      .bf_sum_i    (cs_sum),
      .fft_valid_o (fft_in_valid),
      .fft_tag_o   (fft_in_tag),
      .fft_data_o  (fft_in_data),
      .ifft_valid_i(ifft_valid),
      .ifft_tag_i  (ifft_tag),
      .ifft_data_i (ifft_data),
      .rf_valid_o  (rf_valid),
      .rf_tag_o    (rf_tag),
      .rf_beam_o   (rf_beam)
  );

  lbf_fft #(
      .INVERSE(1'b0)
  ) u_fft_fwd (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (fft_in_valid),
      .in_tag_i   (fft_in_tag),
      .in_data_i  (fft_in_data),
      .out_valid_o(spec_valid),
      .out_tag_o  (spec_tag),
      .out_data_o (spec_data)
  );

  lbf_specfilt u_specfilt (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .desc_i          (desc),
      .in_valid_i      (spec_valid),
      .in_tag_i        (spec_tag),
      .in_data_i       (spec_data),
      .coef_req_valid_o(coef_req_valid),
      .coef_req_bank_o (coef_req_bank),
      .coef_req_bin_o  (coef_req_bin),
      .coef_i          (coef),
      .out_valid_o     (filt_valid),
      .out_tag_o       (filt_tag),
      .out_data_o      (filt_data)
  );

  lbf_pair_reorder u_pair_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (filt_valid),
      .in_tag_i   (filt_tag),
      .in_data_i  (filt_data),
      .out_valid_o(nat_valid),
      .out_tag_o  (nat_tag),
      .out_data_o (nat_data)
  );

  // The framer keeps only lane 1 (time samples 128 to 255) of the inverse transform.
  lbf_fft #(
      .INVERSE   (1'b1),
      .KEEP_LANES(2'b10)
  ) u_fft_inv (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (nat_valid),
      .in_tag_i   (nat_tag),
      .in_data_i  (nat_data),
      .out_valid_o(ifft_valid),
      .out_tag_o  (ifft_tag),
      .out_data_o (ifft_data)
  );

  // BACK END AND OUTPUT
  lbf_ddc u_ddc (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .tb_i       (tb),
      .tick_next_i(tick_next),
      .desc_i     (desc),
      .bank_regs_i(bank_regs),
      .gain_i     (gain_table),
      .rf_valid_i (rf_valid),
      .rf_tag_i   (rf_tag),
      .rf_beam_i  (rf_beam),
      .iq_valid_o (iq_valid),
      .iq_tag_o   (iq_tag),
      .iq_o       (iq),
      .iq_sat_o   (iq_sat)
  );

  lbf_packer u_packer (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .desc_i           (desc),
      .status_i         (line_status),
      .iq_valid_i       (iq_valid),
      .iq_tag_i         (iq_tag),
      .iq_i             (iq),
      .iq_sat_i         (iq_sat),
      .refuse_drop_i    (refuse_drop),
      .release_i        (selftest_release),
      .line_done_valid_o(line_done_valid),
      .line_done_slot_o (line_done_slot),
      .overrun_drop_o   (overrun_drop),
      .idle_o           (packer_idle),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .m_axis_tlast_o   (m_axis_tlast_o),
      .m_axis_tuser_o   (m_axis_tuser_o),
      .sig_valid_o      (sig_valid),
      .sig_data_o       (sig_data)
  );

  // ASSERTIONS
  // Known outputs
  `LBF_ASSERT_KNOWN(a_pready_known, pready_o, clk_i, rst_n)
  `LBF_ASSERT_KNOWN_IF(a_pslverr_known, psel_i && penable_i && pready_o, pslverr_o, clk_i, rst_n)
  `LBF_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_n)
  `LBF_ASSERT_KNOWN(a_cas_valid_known, cas_valid_o, clk_i, rst_n)
  `LBF_ASSERT_KNOWN_IF(a_tuser_known, m_axis_tvalid_o, m_axis_tuser_o, clk_i, rst_n)

  // Known read data
  // A read of a scan-table or spectrum word returns what the RAM holds, which is undefined
  // until the word is written. The control block checks the bytes written to the last row.
`ifdef LBF_CHECK_LOGIC
  function automatic logic ram_word_read(logic [APB_ADDR_W-3:0] addr, logic write);
    logic [APB_ADDR_W-3:0] word;
    word = addr - SHADOW_BASE[APB_ADDR_W-1:2];
    return !write && (word < (APB_ADDR_W - 2)'(ELEM_OFS) ||
                      (word >= (APB_ADDR_W - 2)'(SPEC_OFS) &&
                       word < (APB_ADDR_W - 2)'(SPEC_OFS + SPEC_WORDS)));
  endfunction

  `LBF_ASSERT_KNOWN_IF(a_prdata_known,
                       psel_i && penable_i && pready_o &&
                           !(ram_word_read(paddr_i[APB_ADDR_W-1:2], pwrite_i) && !pslverr_o),
                       prdata_o, clk_i, rst_n)
`endif

  // Period-rate streams, valid in the tick cycle and data held for the period
  `LBF_ASSERT(a_sample_in_tick, sample_valid |-> tb.tick, clk_i, rst_n)
  `LBF_ASSERT(a_dg_in_tick, dg_valid |-> tb.tick, clk_i, rst_n)
  `LBF_ASSERT(a_ap_in_tick, ap_valid |-> tb.tick, clk_i, rst_n)
  `LBF_ASSERT(a_cb_in_tick, cb_valid |-> tb.tick, clk_i, rst_n)
  `LBF_ASSERT(a_bf_in_tick, bf_valid |-> tb.tick, clk_i, rst_n)
  `LBF_ASSERT(a_iq_in_tick, iq_valid |-> tb.tick, clk_i, rst_n)
  `LBF_ASSERT(a_dg_tag_holds, dg_valid |=> $stable(dg_tag), clk_i, rst_n)
  `LBF_ASSERT(a_ap_tag_holds, ap_valid |=> $stable(ap_tag), clk_i, rst_n)
  `LBF_ASSERT(a_cb_tag_holds, cb_valid |=> $stable(cb_tag), clk_i, rst_n)
  `LBF_ASSERT(a_bf_holds, bf_valid |=> $stable({bf_tag, bf_sum}), clk_i, rst_n)
  `LBF_ASSERT(a_iq_holds, iq_valid |=> $stable({iq_tag, iq, iq_sat}), clk_i, rst_n)

  // Cascade output in the second cycle of the period
  `LBF_ASSERT(a_cas_in_second_cycle, cas_valid_o |-> !tb.tick, clk_i, rst_n)
  `LBF_ASSERT(a_cas_holds, cas_valid_o |=> $stable({cas_tag_o, cas_sum_o}), clk_i, rst_n)
  `LBF_ASSERT(a_cas_first_with_valid, cas_first_o |-> cas_valid_o, clk_i, rst_n)

  // Block streams between the transforms and the filter
`ifndef SYNTHESIS
  localparam int unsigned NUM_BLOCK_STREAMS = 3;
  localparam int unsigned BEAT_W = $clog2(BLOCK_LEN);

  logic block_valid[NUM_BLOCK_STREAMS];
  lbf_blk_tag_t block_tag[NUM_BLOCK_STREAMS];

  assign block_valid = '{spec_valid, filt_valid, nat_valid};
  assign block_tag   = '{spec_tag, filt_tag, nat_tag};

  for (genvar i = 0; i < NUM_BLOCK_STREAMS; i++) begin : gen_block_checks
    logic [BEAT_W-1:0] beat_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        beat_q <= '0;
      end else if (block_valid[i]) begin
        beat_q <= beat_q + 1'b1;
      end
    end

    `LBF_ASSERT(a_no_gap, beat_q != '0 |-> block_valid[i], clk_i, rst_n)
    `LBF_ASSERT(a_sop, block_valid[i] |-> block_tag[i].sop == (beat_q == '0), clk_i, rst_n)
    `LBF_ASSERT(a_eop, block_valid[i] |-> block_tag[i].eop == (beat_q == '1), clk_i, rst_n)
  end
`endif

endmodule
