// Configuration banks: two physical copies of every table, shadow access, CRC check and commit.
`include "lbf_assert.svh"

module lbf_cfgbank
  import lbf_pkg::*;
  import lbf_control_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,

    // shadow access
    input logic shadow_req_i,
    input logic shadow_write_i,
    input logic [SHADOW_WORD_W-1:0] shadow_word_i,
    input logic [31:0] shadow_wdata_i,
    input logic [3:0] shadow_strb_i,
    output logic shadow_done_o,
    output logic shadow_err_o,
    output logic [31:0] shadow_rdata_o,

    // commit
    input logic commit_req_i,
    input logic [31:0] crc_expected_i,
    output logic [31:0] crc_computed_o,
    output logic commit_pending_o,
    output logic commit_armed_o,
    output logic shadow_busy_o,
    output logic bank_valid_o,
    output logic active_bank_o,
    output logic [GEN_W-1:0] generation_o,
    output logic crc_fail_o,
    output logic commit_abort_o,
    output logic commit_done_o,

    // line sequencer
    input logic fire_i,
    input logic eval_busy_i,
    input logic slots_empty_i,
    input logic [NUM_BANKS-1:0] bank_in_use_i,
    output logic fire_bank_o,
    output logic [GEN_W-1:0] fire_generation_o,
    output logic fire_bank_valid_o,
    input logic scan_req_i,
    input logic scan_bank_i,
    input logic [ROW_INDEX_W-1:0] scan_row_i,
    output logic [ROW_W-1:0] scan_rdata_o,

    // tables
    output lbf_point_t elem_o[NUM_BANKS][NUM_CHANNELS],
    output logic [APOD_W-1:0] apod_o[NUM_BANKS][APOD_TABLE_LEN],
    output logic [GAIN_W-1:0] gain_o[NUM_BANKS][GAIN_TABLE_LEN],
    output lbf_bank_regs_t bank_regs_o[NUM_BANKS],
    input logic coef_req_valid_i,
    input logic coef_req_bank_i,
    input logic [BIN_W-1:0] coef_req_bin_i,
    output lbf_coef_set_t coef_o
);

  localparam int unsigned ELEM_ROW_W = $clog2(NUM_CHANNELS / ROW_WORDS);
  localparam int unsigned TABLE_ROW_W = 6;  // rows of a register table, 0 to 63
  localparam int unsigned ENTRY_W = 7;

  typedef enum logic [1:0] {
    ACC_IDLE = 2'd0,
    ACC_LOOKUP = 2'd1,
    ACC_COMPLETE = 2'd2
  } lbf_access_e;

  // BANK STATE
  logic active_q;
  logic valid_q;
  logic [GEN_W-1:0] generation_q;
  logic shadow;
  logic shadow_busy;
  lbf_commit_e commit_q;
  lbf_commit_e commit_d;
  logic swap_now;

  assign shadow = !active_q;
  assign shadow_busy = bank_in_use_i[shadow];

  // SHADOW WORD DECODE
  function automatic lbf_table_e decode_table(logic [SHADOW_WORD_W-1:0] word);
    logic [SHADOW_WORD_W-1:0] elem_end;
    elem_end = SHADOW_WORD_W'(ELEM_OFS) + SHADOW_WORD_W'(NUM_CHANNELS);
    if (word < SHADOW_WORD_W'(ELEM_OFS)) begin
      return TABLE_SCAN;
    end else if (word < elem_end) begin
      return TABLE_ELEM;
    end else if (word >= SHADOW_WORD_W'(APOD_OFS) && word < SHADOW_WORD_W'(GAIN_OFS)) begin
      return TABLE_APOD;
    end else if (word >= SHADOW_WORD_W'(GAIN_OFS) && word < SHADOW_WORD_W'(BREG_OFS)) begin
      return TABLE_GAIN;
    end else if (word >= SHADOW_WORD_W'(BREG_OFS) &&
                 word < SHADOW_WORD_W'(BREG_OFS) + SHADOW_WORD_W'(BREG_WORDS)) begin
      return TABLE_BREG;
    end else if (word >= SHADOW_WORD_W'(SPEC_OFS) &&
                 word < SHADOW_WORD_W'(SPEC_OFS) + SHADOW_WORD_W'(SPEC_WORDS)) begin
      return TABLE_SPEC;
    end
    return TABLE_NONE;
  endfunction

  lbf_table_e req_table;
  logic [ROW_INDEX_W-1:0] req_row;
  logic [1:0] req_sel;
  logic req_err;

  // A start depth below the minimum, or written only in part, is refused.
  logic depth_err;

  assign depth_err = shadow_write_i &&
      shadow_word_i == SHADOW_WORD_W'(BREG_OFS) + SHADOW_WORD_W'(BREG_START_DEPTH) &&
      (shadow_strb_i[1:0] != 2'b11 || shadow_wdata_i[DEPTH_W-1:0] < DEPTH_W'(START_DEPTH_MIN));

  // A spectrum row holds one bin of one lane for the four partitions.
  assign req_table = decode_table(shadow_word_i);
  assign req_row = req_table == TABLE_SPEC ? ROW_INDEX_W'(shadow_word_i[BIN_W:0]) :
      shadow_word_i[ROW_INDEX_W+1:2];
  assign req_sel = req_table == TABLE_SPEC ? shadow_word_i[BIN_W+2:BIN_W+1] : shadow_word_i[1:0];
  assign req_err = req_table == TABLE_NONE || shadow_busy || depth_err;

  // ENTRY INSIDE A REGISTER TABLE
  logic [ENTRY_W-1:0] req_base;
  logic [ENTRY_W-1:0] req_entry;

  always_comb begin
    unique case (req_table)
      TABLE_ELEM: req_base = ENTRY_W'(ELEM_OFS);
      TABLE_APOD: req_base = ENTRY_W'(APOD_OFS);
      TABLE_GAIN: req_base = ENTRY_W'(GAIN_OFS);
      TABLE_BREG: req_base = ENTRY_W'(BREG_OFS);
      default: req_base = '0;
    endcase
  end

  assign req_entry = shadow_word_i[ENTRY_W-1:0] - req_base;

  // REGISTER TABLES
  lbf_point_t elem_q[NUM_BANKS][NUM_CHANNELS];
  logic [APOD_W-1:0] apod_q[NUM_BANKS][APOD_TABLE_LEN];
  logic [GAIN_W-1:0] gain_q[NUM_BANKS][GAIN_TABLE_LEN];
  logic [31:0] breg_q[NUM_BANKS][BREG_WORDS];

  // ROW READ, one per cycle for the host or the CRC engine
  lbf_access_e access_q;
  logic access_write_q;
  logic access_err_q;
  logic access_bank_q;
  lbf_table_e access_table_q;
  logic [ROW_INDEX_W-1:0] access_row_q;
  logic [1:0] access_sel_q;
  logic [ENTRY_W-1:0] access_entry_q;  // word index inside a register table
  logic [31:0] access_wdata_q;
  logic [3:0] access_strb_q;
  logic [ROW_W-1:0] merged_row_q;
  logic [31:0] merged_word_q;
  logic write_now;

  logic crc_issue;
  lbf_table_e crc_table;
  logic [ROW_INDEX_W-1:0] crc_row;
  logic crc_stall;

  logic host_read;
  logic read_valid;
  lbf_table_e read_table;
  logic [ROW_INDEX_W-1:0] read_row;
  logic [ROW_W-1:0] table_row;

  assign write_now  = access_q == ACC_COMPLETE && access_write_q && !access_err_q;
  assign host_read  = shadow_req_i && !req_err;
  assign crc_stall  = shadow_req_i || write_now;
  assign read_valid = host_read || crc_issue;
  assign read_table = host_read ? req_table : crc_table;
  assign read_row   = host_read ? req_row : crc_row;

  always_comb begin
    table_row = '0;
    for (int i = 0; i < ROW_WORDS; i++) begin
      unique case (read_table)
        TABLE_ELEM: table_row[32*i+:32] = elem_q[shadow][{read_row[ELEM_ROW_W-1:0], 2'(i)}];
        TABLE_APOD: table_row[32*i+:32] = 32'(apod_q[shadow][{read_row[TABLE_ROW_W-3:0], 2'(i)}]);
        TABLE_GAIN: table_row[32*i+:32] = 32'(gain_q[shadow][{read_row[TABLE_ROW_W-3:0], 2'(i)}]);
        TABLE_BREG: table_row[32*i+:32] = breg_q[shadow][{read_row[1:0], 2'(i)}];
        default: ;
      endcase
    end
  end

  logic read_valid_q;
  logic read_host_q;
  logic read_bank_q;
  lbf_table_e read_table_q;
  logic read_lane_q;  // lane of a spectrum row
  logic [ROW_W-1:0] table_row_q;
  logic [ROW_W-1:0] read_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_host_q  <= 1'b0;
      read_bank_q  <= 1'b0;
      read_table_q <= TABLE_NONE;
      read_lane_q  <= 1'b0;
    end else begin
      read_valid_q <= read_valid;
      read_host_q  <= host_read;
      if (read_valid) begin
        read_bank_q  <= shadow;
        read_table_q <= read_table;
        read_lane_q  <= read_row[BIN_W];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid) begin
      table_row_q <= table_row;
    end
  end

  // SCAN TABLE RAMS
  logic [ROW_W-1:0] scan_rdata[NUM_BANKS];
  logic seq_bank_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_scan
    logic seq_use;
    logic host_use_read;
    logic host_use_write;

    assign seq_use = scan_req_i && scan_bank_i == 1'(b);
    assign host_use_read = read_valid && read_table == TABLE_SCAN && shadow == 1'(b);
    assign host_use_write = write_now && access_table_q == TABLE_SCAN && access_bank_q == 1'(b);

    lbf_sram_1p #(
        .DEPTH(SCAN_ROWS),
        .WIDTH(ROW_W)
    ) u_scan (
        .clk_i  (clk_i),
        .req_i  (seq_use || host_use_read || host_use_write),
        .we_i   (!seq_use && host_use_write),
        .addr_i (seq_use ? scan_row_i : (host_use_write ? access_row_q : read_row)),
        .wdata_i(merged_row_q),
        .rdata_o(scan_rdata[b])
    );

    `LBF_ASSERT(scan_port_shared, !(seq_use && (host_use_read || host_use_write)))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_bank_q <= 1'b0;
    end else if (scan_req_i) begin
      seq_bank_q <= scan_bank_i;
    end
  end

  assign scan_rdata_o = scan_rdata[seq_bank_q];

  // SPECTRUM RAMS, one per bank and lane
  logic [ROW_W-1:0] spec_rdata[NUM_BANKS][2];
  logic crc_spec_issue;
  logic [BIN_W-1:0] crc_spec_bin;
  logic [ROW_W-1:0] crc_spec_data[2];
  logic coef_valid_q;
  logic coef_bank_q;
  lbf_coef_set_t coef_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_spec_bank
    for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
      logic filter_use;
      logic host_use_read;
      logic crc_use;
      logic host_use_write;

      assign filter_use = coef_req_valid_i && coef_req_bank_i == 1'(b);
      assign host_use_read = host_read && req_table == TABLE_SPEC && shadow == 1'(b) &&
          req_row[BIN_W] == 1'(lane);
      assign crc_use = crc_spec_issue && shadow == 1'(b);
      assign host_use_write = write_now && access_table_q == TABLE_SPEC &&
          access_bank_q == 1'(b) && access_row_q[BIN_W] == 1'(lane);

      lbf_sram_2p #(
          .DEPTH(BLOCK_LEN),
          .WIDTH(ROW_W)
      ) u_spec (
          .clk_i(clk_i),
          .we_i(host_use_write),
          .waddr_i(access_row_q[BIN_W-1:0]),
          .wdata_i(merged_row_q),
          .re_i(filter_use || host_use_read || crc_use),
          .raddr_i(filter_use ? coef_req_bin_i : (host_use_read ? req_row[BIN_W-1:0] :
                                                                  crc_spec_bin)),
          .rdata_o(spec_rdata[b][lane])
      );

      `LBF_ASSERT(spec_port_shared, !(filter_use && (host_use_read || crc_use)))
      `LBF_ASSERT(spec_host_before_crc, !(host_use_read && crc_use))
    end
  end

  assign crc_spec_data = spec_rdata[shadow];

  // COEFFICIENT READ, COEF_LAT cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_valid_q <= 1'b0;
      coef_bank_q  <= 1'b0;
    end else begin
      coef_valid_q <= coef_req_valid_i;
      if (coef_req_valid_i) begin
        coef_bank_q <= coef_req_bank_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else if (coef_valid_q) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int p = 0; p < MAX_PARTITIONS; p++) begin
          coef_q[lane][p] <= spec_rdata[coef_bank_q][lane][32*p+:32];
        end
      end
    end
  end

  assign coef_o = coef_q;

  // READ DATA SELECT
  always_comb begin
    unique case (read_table_q)
      TABLE_SCAN: read_data = scan_rdata[read_bank_q];
      TABLE_SPEC: read_data = spec_rdata[read_bank_q][read_lane_q];
      default: read_data = table_row_q;
    endcase
  end

  // HOST ACCESS, read-modify-write of one row
  logic [31:0] access_mask;
  logic [31:0] old_word;
  logic [31:0] new_word;
  logic [ROW_W-1:0] new_row;

  assign access_mask = {
    {8{access_strb_q[3]}}, {8{access_strb_q[2]}}, {8{access_strb_q[1]}}, {8{access_strb_q[0]}}
  };
  assign old_word = read_data[32*access_sel_q+:32];
  assign new_word = (old_word & ~access_mask) | (access_wdata_q & access_mask);

  always_comb begin
    new_row = read_data;
    new_row[32*access_sel_q+:32] = new_word;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= ACC_IDLE;
      access_write_q <= 1'b0;
      access_err_q <= 1'b0;
      access_bank_q <= 1'b0;
      access_table_q <= TABLE_NONE;
      access_row_q <= '0;
      access_sel_q <= '0;
      access_entry_q <= '0;
      access_wdata_q <= '0;
      access_strb_q <= '0;
    end else begin
      unique case (access_q)
        ACC_IDLE: begin
          if (shadow_req_i) begin
            access_q <= ACC_LOOKUP;
            access_write_q <= shadow_write_i;
            access_err_q <= req_err;
            access_bank_q <= shadow;
            access_table_q <= req_table;
            access_row_q <= req_row;
            access_sel_q <= req_sel;
            access_entry_q <= req_entry;
            access_wdata_q <= shadow_wdata_i;
            access_strb_q <= shadow_strb_i;
          end
        end
        ACC_LOOKUP: access_q <= ACC_COMPLETE;
        default: access_q <= ACC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_q == ACC_LOOKUP) begin
      merged_row_q  <= new_row;
      merged_word_q <= new_word;
    end
  end

  assign shadow_done_o  = access_q == ACC_LOOKUP;
  assign shadow_err_o   = access_err_q;
  assign shadow_rdata_o = access_err_q ? '0 : old_word;

  // REGISTER TABLE WRITES
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_tables
    logic bank_write;

    assign bank_write = write_now && access_bank_q == 1'(b);

    for (genvar e = 0; e < NUM_CHANNELS; e++) begin : gen_elem
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          elem_q[b][e] <= '0;
        end else if (bank_write && access_table_q == TABLE_ELEM &&
                     access_entry_q == ENTRY_W'(e)) begin
          elem_q[b][e] <= merged_word_q;
        end
      end
    end

    for (genvar e = 0; e < APOD_TABLE_LEN; e++) begin : gen_apod
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          apod_q[b][e] <= '0;
        end else if (bank_write && access_table_q == TABLE_APOD &&
                     access_entry_q == ENTRY_W'(e)) begin
          apod_q[b][e] <= merged_word_q[APOD_W-1:0];
        end
      end
    end

    for (genvar e = 0; e < GAIN_TABLE_LEN; e++) begin : gen_gain
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          gain_q[b][e] <= '0;
        end else if (bank_write && access_table_q == TABLE_GAIN &&
                     access_entry_q == ENTRY_W'(e)) begin
          gain_q[b][e] <= merged_word_q[GAIN_W-1:0];
        end
      end
    end

    for (genvar e = 0; e < BREG_WORDS; e++) begin : gen_breg
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          breg_q[b][e] <= '0;
        end else if (bank_write && access_table_q == TABLE_BREG &&
                     access_entry_q == ENTRY_W'(e)) begin
          breg_q[b][e] <= merged_word_q;
        end
      end
    end

    assign bank_regs_o[b] = '{
            output_shift: breg_q[b][4][3:0],
            nco_step: breg_q[b][3][15:0],
            aperture_slope: breg_q[b][2][15:0],
            start_depth: breg_q[b][1][DEPTH_W-1:0],
            num_lines: breg_q[b][0][LINE_INDEX_W:0]
        };
  end

  assign elem_o = elem_q;
  assign apod_o = apod_q;
  assign gain_o = gain_q;

  // CRC ENGINE
  logic crc_start;
  logic crc_finish;
  logic crc_match;
  logic [31:0] crc_value;
  logic [31:0] crc_computed_q;

  assign crc_start = commit_d == COMMIT_CHECK && commit_q != COMMIT_CHECK;
  assign crc_match = crc_value == crc_expected_i;

  lbf_control_crc #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_crc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (crc_start),
      .run_i         (commit_q == COMMIT_CHECK),
      .stall_i       (crc_stall),
      .prefix_issue_o(crc_issue),
      .prefix_table_o(crc_table),
      .prefix_row_o  (crc_row),
      .prefix_valid_i(read_valid_q && !read_host_q),
      .prefix_data_i (read_data),
      .spec_issue_o  (crc_spec_issue),
      .spec_bin_o    (crc_spec_bin),
      .spec_data_i   (crc_spec_data),
      .done_o        (crc_finish),
      .crc_o         (crc_value)
  );

  // COMMIT
  logic abort;

  assign abort = write_now && (commit_q == COMMIT_CHECK || commit_q == COMMIT_ARMED);
  assign swap_now = commit_q == COMMIT_ARMED && !write_now && !shadow_req_i &&
      access_q != ACC_LOOKUP && !eval_busy_i && (fire_i || slots_empty_i);

  always_comb begin
    commit_d = commit_q;
    unique case (commit_q)
      COMMIT_IDLE: begin
        if (commit_req_i) begin
          commit_d = shadow_busy ? COMMIT_WAIT : COMMIT_CHECK;
        end
      end
      COMMIT_WAIT: begin
        if (!shadow_busy) begin
          commit_d = COMMIT_CHECK;
        end
      end
      COMMIT_CHECK: begin
        if (abort) begin
          commit_d = COMMIT_IDLE;
        end else if (crc_finish) begin
          commit_d = crc_match ? COMMIT_ARMED : COMMIT_IDLE;
        end
      end
      default: begin
        if (abort || swap_now) begin
          commit_d = COMMIT_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= COMMIT_IDLE;
      active_q <= 1'b0;
      valid_q <= 1'b0;
      generation_q <= '0;
      crc_computed_q <= '0;
    end else begin
      commit_q <= commit_d;
      if (swap_now) begin
        active_q <= shadow;
        valid_q <= 1'b1;
        generation_q <= generation_q + 1'b1;
      end
      if (crc_finish && !abort) begin
        crc_computed_q <= crc_value;
      end
    end
  end

  assign crc_fail_o = commit_q == COMMIT_CHECK && !abort && crc_finish && !crc_match;
  assign commit_abort_o = abort;
  assign commit_done_o = swap_now;
  assign crc_computed_o = crc_computed_q;
  assign commit_pending_o = commit_q == COMMIT_WAIT || commit_q == COMMIT_CHECK;
  assign commit_armed_o = commit_q == COMMIT_ARMED;
  assign shadow_busy_o = shadow_busy;
  assign bank_valid_o = valid_q;
  assign active_bank_o = active_q;
  assign generation_o = generation_q;

  assign fire_bank_o = swap_now ? shadow : active_q;
  assign fire_generation_o = swap_now ? generation_q + 1'b1 : generation_q;
  assign fire_bank_valid_o = valid_q || swap_now;

  // ASSERTIONS
  `LBF_ASSERT(request_when_idle, shadow_req_i |-> access_q == ACC_IDLE)
  `LBF_ASSERT(swap_only_armed, swap_now |-> commit_q == COMMIT_ARMED)
  `LBF_ASSERT(generation_steps, !swap_now |=> $stable(generation_q) && $stable(active_q))
  `LBF_ASSERT(no_swap_in_access, swap_now |-> access_q != ACC_LOOKUP && !shadow_req_i)
  `LBF_ASSERT(no_swap_in_eval, swap_now |-> !eval_busy_i)
  `LBF_ASSERT(filter_reads_used_bank,
              coef_req_valid_i |-> coef_req_bank_i == active_q || bank_in_use_i[coef_req_bank_i])
  `LBF_ASSERT(coef_latency, coef_req_valid_i |-> ##COEF_LAT $past(coef_valid_q))
  `LBF_ASSERT(crc_idle_outside_check, commit_q != COMMIT_CHECK |-> !crc_issue && !crc_spec_issue)
  `LBF_ASSERT(armed_not_busy, commit_q == COMMIT_ARMED |-> !shadow_busy)
  `LBF_ASSERT(
      shadow_access_bank,
      access_q == ACC_LOOKUP && !access_err_q |-> access_bank_q == shadow && !bank_in_use_i[access_bank_q])
  `LBF_ASSERT(write_to_unused_bank,
              write_now |-> access_bank_q == shadow && !bank_in_use_i[access_bank_q])
  `LBF_ASSERT_KNOWN(commit_known, commit_q)

  // WRITTEN BYTES OF THE LAST RAM ROW
  // The scan and spectrum rows are not reset, and a host write carries the other bytes of its
  // row from the RAM, so write and read data are known only in the bytes the host has written.
  // The bytes written to the last row are recorded for the checks of its writes and reads.
`ifdef LBF_CHECK_LOGIC
  localparam int unsigned ROW_BYTES = ROW_W / 8;

  function automatic logic [ROW_W-1:0] row_byte_mask(logic [ROW_BYTES-1:0] bytes);
    logic [ROW_W-1:0] mask;
    for (int i = 0; i < ROW_BYTES; i++) begin
      mask[8*i+:8] = {8{bytes[i]}};
    end
    return mask;
  endfunction

  logic ram_access;
  logic written_valid_q;
  logic written_bank_q;
  lbf_table_e written_table_q;
  logic [ROW_INDEX_W-1:0] written_row_q;
  logic [ROW_BYTES-1:0] written_bytes_q;
  logic written_row_hit;
  logic [ROW_BYTES-1:0] written_bytes;
  logic [ROW_W-1:0] written_mask;

  assign ram_access = !access_err_q &&
      (access_table_q == TABLE_SCAN || access_table_q == TABLE_SPEC);
  assign written_row_hit = written_valid_q && written_bank_q == access_bank_q &&
      written_table_q == access_table_q && written_row_q == access_row_q;
  assign written_bytes = (written_row_hit ? written_bytes_q : '0) |
      (ROW_BYTES'(access_strb_q) << 4 * access_sel_q);
  assign written_mask = row_byte_mask(written_bytes_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= 1'b0;
      written_bank_q  <= 1'b0;
      written_table_q <= TABLE_NONE;
      written_row_q   <= '0;
      written_bytes_q <= '0;
    end else if (write_now && ram_access) begin
      written_valid_q <= 1'b1;
      written_bank_q  <= access_bank_q;
      written_table_q <= access_table_q;
      written_row_q   <= access_row_q;
      written_bytes_q <= written_bytes;
    end
  end

  `LBF_ASSERT_KNOWN_IF(ram_wdata_known, write_now && ram_access,
                       merged_row_q & row_byte_mask(written_bytes))
  `LBF_ASSERT_KNOWN_IF(ram_rdata_known,
                       shadow_done_o && !access_write_q && ram_access && written_row_hit,
                       shadow_rdata_o & written_mask[32*access_sel_q+:32])
`endif

`ifdef FORMAL
  // FORMAL PROPERTIES
  always_comb begin
    if (rst_ni) begin
      if (access_q == ACC_LOOKUP && !access_err_q) begin
        assert (access_bank_q == shadow);
        assert (!bank_in_use_i[access_bank_q]);
      end
      if (write_now) begin
        assert (access_bank_q == shadow);
        assert (!bank_in_use_i[access_bank_q]);
      end
      if (swap_now) assert (!eval_busy_i);
    end
  end
`endif

endmodule
