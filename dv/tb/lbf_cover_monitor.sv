// Functional cover points of the test plan, bound into lbf_top.
module lbf_cover_monitor
  import lbf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tx_fire_i,
    input logic [NUM_SLOTS-1:0] slot_valid_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic admit_valid_i,
    input logic [SLOT_W-1:0] admit_slot_i,
    input logic dg_valid_i,
    input lbf_tag_t dg_tag_i,
    input lbf_tap_sel_t dg_tap_i[NUM_CHANNELS][NUM_BEAMS],
    input logic bf_valid_i,
    input lbf_tag_t bf_tag_i,
    input logic fe_status_valid_i,
    input logic [SLOT_W-1:0] fe_status_slot_i,
    input lbf_line_status_t fe_status_i,
    input logic cas_late_i,
    input logic fft_valid_i,
    input lbf_blk_tag_t fft_tag_i,
    input logic line_done_valid_i,
    input logic [SLOT_W-1:0] line_done_slot_i,
    input logic overrun_drop_i,
    input logic commit_req_i,
    input logic crc_fail_i,
    input logic commit_abort_i,
    input logic freeze_req_i,
    input logic selftest_hold_i
);

  // A beam counts as steered to the limit from sin 44.9 degrees (s1.30), so that the
  // rounded sine of a 45-degree entry passes on either side.
  localparam logic signed [DIR_W-1:0] STEER_LIMIT = DIR_W'(757_923_828);

  typedef enum logic [3:0] {
    EV_COMMIT_FRONT_LAST,
    EV_COMMIT_BACK_LAST,
    EV_PARTITION_DROP,
    EV_MASK_STEER_PLUS,
    EV_MASK_STEER_MINUS,
    EV_MASK_COUNTED,
    EV_OVERRUN,
    EV_CASCADE_LATE,
    EV_COMMIT_ABORT,
    EV_CRC_FAIL,
    EV_FREEZE_IN_FLIGHT,
    EV_SELFTEST_IN_FLIGHT,
    EV_SELFTEST_FIRE
  } lbf_cover_event_e;

  localparam int unsigned NUM_EVENTS = 13;

  // COVERGROUPS
  lbf_cover_event_e event_code;
  logic [1:0] line_decimation;
  logic [1:0] line_partitions_m1;

  covergroup cg_corner;
    cp_event: coverpoint event_code {
      bins commit_front_last_block = {EV_COMMIT_FRONT_LAST};
      bins commit_back_last_block = {EV_COMMIT_BACK_LAST};
      bins partitions_4_to_1 = {EV_PARTITION_DROP};
      bins mask_steer_plus_45 = {EV_MASK_STEER_PLUS};
      bins mask_steer_minus_45 = {EV_MASK_STEER_MINUS};
      bins mask_steer_counted = {EV_MASK_COUNTED};
      bins overrun = {EV_OVERRUN};
      bins cascade_late = {EV_CASCADE_LATE};
      bins commit_abort = {EV_COMMIT_ABORT};
      bins crc_fail = {EV_CRC_FAIL};
      bins freeze_in_flight = {EV_FREEZE_IN_FLIGHT};
      bins selftest_in_flight = {EV_SELFTEST_IN_FLIGHT};
      bins selftest_fire = {EV_SELFTEST_FIRE};
    }
  endgroup

  covergroup cg_line_mode;
    cp_decimation: coverpoint line_decimation {
      bins dec2 = {DEC_2};
      bins dec4 = {DEC_4};
      bins dec8 = {DEC_8};
    }
    cp_partitions: coverpoint line_partitions_m1 {
      bins p1 = {0};
      bins p2 = {1};
      bins p3 = {2};
      bins p4 = {3};
    }
    x_mode: cross cp_decimation, cp_partitions;
  endgroup

  cg_corner corner = new();
  cg_line_mode line_mode = new();

  // LINE TRACKING
  logic front_last_q;  // front end inside the last 128 samples of its line
  logic [1:0] prev_partitions_m1_q;
  logic [SLOT_W-1:0] prev_slot_q;
  logic prev_known_q;
  logic freeze_q;
  logic selftest_q;

  function automatic logic at_limit(input logic signed [DIR_W-1:0] sin_theta, input logic plus);
    return plus ? sin_theta >= STEER_LIMIT : sin_theta <= -STEER_LIMIT;
  endfunction

  function automatic logic line_at_limit(input lbf_desc_t desc);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      hit |= at_limit(desc.entry.beam[b].sin_theta, 1'b1) ||
          at_limit(desc.entry.beam[b].sin_theta, 1'b0);
    end
    return hit;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_last_q <= 1'b0;
      prev_partitions_m1_q <= '0;
      prev_slot_q <= '0;
      prev_known_q <= 1'b0;
      freeze_q <= 1'b0;
      selftest_q <= 1'b0;
    end else begin
      if (bf_valid_i) begin
        front_last_q <= !bf_tag_i.last && (NSAMP_W + 1)'(bf_tag_i.index) + (NSAMP_W + 1)'(BLOCK_LEN)
            >= (NSAMP_W + 1)'(desc_i[bf_tag_i.slot].entry.num_samples);
      end
      if (admit_valid_i) begin
        prev_partitions_m1_q <= desc_i[admit_slot_i].entry.partitions_m1;
        prev_slot_q <= admit_slot_i;
        prev_known_q <= 1'b1;
      end
      freeze_q <= freeze_req_i;
      selftest_q <= selftest_hold_i;
    end
  end

  // SAMPLING
  logic [NUM_EVENTS-1:0] events;

  always_comb begin
    logic [NUM_BEAMS-1:0] muted;
    events = '0;
    muted = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) muted[b] |= dg_tap_i[c][b].mute;
    end
    events[EV_COMMIT_FRONT_LAST] = commit_req_i && front_last_q;
    events[EV_COMMIT_BACK_LAST] = commit_req_i && fft_valid_i && fft_tag_i.last_block;
    events[EV_PARTITION_DROP] = admit_valid_i && prev_known_q && slot_valid_i[prev_slot_q] &&
        prev_slot_q != admit_slot_i && prev_partitions_m1_q == 2'd3 &&
        desc_i[admit_slot_i].entry.partitions_m1 == 2'd0;
    if (dg_valid_i) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (muted[b] && at_limit(desc_i[dg_tag_i.slot].entry.beam[b].sin_theta, 1'b1))
          events[EV_MASK_STEER_PLUS] = 1'b1;
        if (muted[b] && at_limit(desc_i[dg_tag_i.slot].entry.beam[b].sin_theta, 1'b0))
          events[EV_MASK_STEER_MINUS] = 1'b1;
      end
    end
    events[EV_MASK_COUNTED] = fe_status_valid_i && fe_status_i.masked_taps != '0 &&
        line_at_limit(desc_i[fe_status_slot_i]);
    events[EV_OVERRUN] = overrun_drop_i;
    events[EV_CASCADE_LATE] = cas_late_i;
    events[EV_COMMIT_ABORT] = commit_abort_i;
    events[EV_CRC_FAIL] = crc_fail_i;
    events[EV_FREEZE_IN_FLIGHT] = freeze_req_i && !freeze_q && slot_valid_i != '0;
    events[EV_SELFTEST_IN_FLIGHT] = selftest_hold_i && !selftest_q && slot_valid_i != '0;
    events[EV_SELFTEST_FIRE] = selftest_hold_i && tx_fire_i;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        if (events[e]) begin
          event_code = lbf_cover_event_e'(e);
          corner.sample();
        end
      end
      if (line_done_valid_i) begin
        line_decimation = desc_i[line_done_slot_i].entry.decimation;
        line_partitions_m1 = desc_i[line_done_slot_i].entry.partitions_m1;
        line_mode.sample();
      end
    end
  end

endmodule

bind lbf_top lbf_cover_monitor #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_cover_monitor (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .tx_fire_i        (tx_fire_i),
    .slot_valid_i     (slot_valid),
    .desc_i           (desc),
    .admit_valid_i    (admit_valid),
    .admit_slot_i     (admit_slot),
    .dg_valid_i       (dg_valid),
    .dg_tag_i         (dg_tag),
    .dg_tap_i         (dg_tap),
    .bf_valid_i       (bf_valid),
    .bf_tag_i         (bf_tag),
    .fe_status_valid_i(fe_status_valid),
    .fe_status_slot_i (fe_status_slot),
    .fe_status_i      (fe_status),
    .cas_late_i       (cas_late),
    .fft_valid_i      (fft_in_valid),
    .fft_tag_i        (fft_in_tag),
    .line_done_valid_i(line_done_valid),
    .line_done_slot_i (line_done_slot),
    .overrun_drop_i   (overrun_drop),
    .commit_req_i     (u_control.commit_req),
    .crc_fail_i       (u_control.crc_fail),
    .commit_abort_i   (u_control.commit_abort),
    .freeze_req_i     (u_control.freeze_req),
    .selftest_hold_i  (u_control.selftest_hold)
);
