// CRC-32 check of the shadow bank: row sequencer, spectrum segments and their combination.
`include "lbf_assert.svh"

module lbf_control_crc
  import lbf_pkg::*;
  import lbf_control_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic run_i,
    input logic stall_i,

    // scan and register tables, one 128-bit row per cycle
    output logic prefix_issue_o,
    output lbf_table_e prefix_table_o,
    output logic [ROW_INDEX_W-1:0] prefix_row_o,
    input logic prefix_valid_i,
    input logic [ROW_W-1:0] prefix_data_i,

    // spectra, one bin of both lanes per cycle
    output logic spec_issue_o,
    output logic [BIN_W-1:0] spec_bin_o,
    input logic [ROW_W-1:0] spec_data_i[2],

    output logic done_o,
    output logic [31:0] crc_o
);

  localparam int unsigned ELEM_ROWS = NUM_CHANNELS / ROW_WORDS;
  localparam int unsigned APOD_ROWS = APOD_TABLE_LEN / ROW_WORDS;
  localparam int unsigned GAIN_ROWS = GAIN_TABLE_LEN / ROW_WORDS;
  localparam int unsigned BREG_ROWS = BREG_WORDS / ROW_WORDS;
  localparam int unsigned NUM_SEGMENTS = 2 * MAX_PARTITIONS;
  localparam int unsigned SEGMENT_ROWS = BLOCK_LEN * 32 / ROW_W;  // zero rows per segment
  localparam int unsigned COMBINE_W = $clog2(NUM_SEGMENTS * SEGMENT_ROWS);

  typedef enum logic [2:0] {
    PHASE_IDLE = 3'd0,
    PHASE_READ = 3'd1,
    PHASE_COMBINE = 3'd2,
    PHASE_DRAIN = 3'd3,
    PHASE_DONE = 3'd4
  } lbf_crc_phase_e;

  lbf_crc_phase_e phase_q;

  // PREFIX ROWS, scan table to bank registers
  logic prefix_issuing_q;
  lbf_table_e prefix_table_q;
  logic [ROW_INDEX_W-1:0] prefix_row_q;
  logic [ROW_INDEX_W-1:0] prefix_last_row;
  logic prefix_issue;

  always_comb begin
    unique case (prefix_table_q)
      TABLE_SCAN: prefix_last_row = ROW_INDEX_W'(SCAN_ROWS - 1);
      TABLE_ELEM: prefix_last_row = ROW_INDEX_W'(ELEM_ROWS - 1);
      TABLE_APOD: prefix_last_row = ROW_INDEX_W'(APOD_ROWS - 1);
      TABLE_GAIN: prefix_last_row = ROW_INDEX_W'(GAIN_ROWS - 1);
      default: prefix_last_row = ROW_INDEX_W'(BREG_ROWS - 1);
    endcase
  end

  assign prefix_issue = prefix_issuing_q && run_i && !stall_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefix_issuing_q <= 1'b0;
      prefix_table_q <= TABLE_SCAN;
      prefix_row_q <= '0;
    end else if (start_i) begin
      prefix_issuing_q <= 1'b1;
      prefix_table_q <= TABLE_SCAN;
      prefix_row_q <= '0;
    end else if (!run_i) begin
      prefix_issuing_q <= 1'b0;
    end else if (prefix_issue) begin
      if (prefix_row_q == prefix_last_row) begin
        prefix_row_q <= '0;
        unique case (prefix_table_q)
          TABLE_SCAN: prefix_table_q <= TABLE_ELEM;
          TABLE_ELEM: prefix_table_q <= TABLE_APOD;
          TABLE_APOD: prefix_table_q <= TABLE_GAIN;
          TABLE_GAIN: prefix_table_q <= TABLE_BREG;
          default: prefix_issuing_q <= 1'b0;
        endcase
      end else begin
        prefix_row_q <= prefix_row_q + 1'b1;
      end
    end
  end

  assign prefix_issue_o = prefix_issue;
  assign prefix_table_o = prefix_table_q;
  assign prefix_row_o   = prefix_row_q;

  // SPECTRUM SEGMENTS
  // Each lane and partition is a segment of 128 words. Its CRC is taken from a zero state
  // while the prefix is read, and folded in afterwards, so the spectra cost no row time.
  logic spec_issuing_q;
  logic [BIN_W-1:0] spec_bin_q;
  logic spec_issue;
  logic spec_valid_q;
  logic [31:0] segment_crc[2][MAX_PARTITIONS];

  assign spec_issue = spec_issuing_q && run_i && !stall_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_issuing_q <= 1'b0;
      spec_bin_q <= '0;
      spec_valid_q <= 1'b0;
    end else begin
      spec_valid_q <= spec_issue;
      if (start_i) begin
        spec_issuing_q <= 1'b1;
        spec_bin_q <= '0;
      end else if (!run_i) begin
        spec_issuing_q <= 1'b0;
      end else if (spec_issue) begin
        spec_bin_q <= spec_bin_q + 1'b1;
        if (spec_bin_q == '1) begin
          spec_issuing_q <= 1'b0;
        end
      end
    end
  end

  assign spec_issue_o = spec_issue;
  assign spec_bin_o   = spec_bin_q;

  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
    for (genvar p = 0; p < MAX_PARTITIONS; p++) begin : gen_partition
      lbf_crc32 #(
          .DATA_W(32),
          .INIT  ('0)
      ) u_segment (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .init_i (start_i),
          .valid_i(spec_valid_q),
          .data_i (spec_data_i[lane][32*p+:32]),
          .xor_i  ('0),
          .state_o(segment_crc[lane][p])
      );
    end
  end

  // PREFIX ROW REGISTER
  // The row read from a RAM macro is registered before the CRC, and the data term of the
  // CRC step has a register of its own, so the macro output and the 128-bit update sit in
  // different cycles.
  logic row_valid_q;
  logic [ROW_W-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= prefix_valid_i && run_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prefix_valid_i) begin
      row_q <= prefix_data_i;
    end
  end

  // COMBINATION
  // Thirty-two zero rows shift the running CRC over one segment, then the segment CRC is
  // added, which is the CRC of the running state followed by the segment.
  logic [COMBINE_W-1:0] combine_q;
  logic reads_done;
  logic combine_add;
  logic [2:0] segment;
  logic main_valid;
  logic [ROW_W-1:0] main_data;
  logic [31:0] main_xor;
  logic [31:0] main_state;

  assign reads_done = !prefix_issuing_q && !prefix_valid_i && !row_valid_q && !spec_issuing_q &&
      !spec_valid_q;
  assign segment = combine_q[COMBINE_W-1-:3];
  assign combine_add = phase_q == PHASE_COMBINE &&
      combine_q[COMBINE_W-4:0] == (COMBINE_W - 3)'(SEGMENT_ROWS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= PHASE_IDLE;
      combine_q <= '0;
    end else if (start_i) begin
      phase_q   <= PHASE_READ;
      combine_q <= '0;
    end else if (!run_i) begin
      phase_q <= PHASE_IDLE;
    end else begin
      unique case (phase_q)
        PHASE_READ: begin
          if (reads_done) begin
            phase_q <= PHASE_COMBINE;
          end
        end
        PHASE_COMBINE: begin
          combine_q <= combine_q + 1'b1;
          if (combine_q == '1) begin
            phase_q <= PHASE_DRAIN;
          end
        end
        PHASE_DRAIN: phase_q <= PHASE_DONE;
        PHASE_DONE: phase_q <= PHASE_IDLE;
        default: ;
      endcase
    end
  end

  assign main_valid = (phase_q == PHASE_READ && row_valid_q) || phase_q == PHASE_COMBINE;
  assign main_data  = phase_q == PHASE_READ ? row_q : '0;
  assign main_xor   = combine_add ? segment_crc[segment[0]][segment[2:1]] : '0;

  lbf_crc32 #(
      .DATA_W    (ROW_W),
      .DATA_STAGE(1'b1)
  ) u_main (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (start_i),
      .valid_i(main_valid && !start_i),
      .data_i (main_data),
      .xor_i  (main_xor),
      .state_o(main_state)
  );

  assign done_o = phase_q == PHASE_DONE && run_i;
  assign crc_o  = ~main_state;

  // ASSERTIONS
  `LBF_ASSERT(start_from_idle, start_i |-> !run_i)
  `LBF_ASSERT(no_reads_in_combine,
              phase_q == PHASE_COMBINE |-> !prefix_valid_i && !row_valid_q && !spec_valid_q)
  `LBF_ASSERT(combine_ends,
              (run_i && phase_q == PHASE_COMBINE && combine_q == '1) |=> phase_q == PHASE_DRAIN)

endmodule
