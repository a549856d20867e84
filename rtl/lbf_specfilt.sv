// Partitioned spectral filter: frequency-domain delay line and per-bin complex FIR.
module lbf_specfilt
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic in_valid_i,
    input lbf_blk_tag_t in_tag_i,
    input lbf_cplx_pair_t in_data_i,
    output logic coef_req_valid_o,
    output logic coef_req_bank_o,
    output logic [BIN_W-1:0] coef_req_bin_o,
    input lbf_coef_set_t coef_i,
    output logic out_valid_o,
    output lbf_blk_tag_t out_tag_o,
    output lbf_cplx_pair_t out_data_o
);

  `include "lbf_assert.svh"

  localparam int unsigned PART_W = $clog2(MAX_PARTITIONS);
  localparam int unsigned WORD_W = $bits(lbf_cplx_t);
  localparam int unsigned TAG_STAGES = 7;  // input to output, cycles

  function automatic logic [BIN_W-1:0] bitrev7(logic [BIN_W-1:0] value);
    for (int i = 0; i < BIN_W; i++) begin
      bitrev7[i] = value[BIN_W-1-i];
    end
  endfunction

  logic in_start;
  logic [PART_W-1:0] blk_partitions_m1_q, partitions_m1;
  lbf_bank_e blk_bank_q, bank;
  logic [MAX_PARTITIONS-1:0] used;

  logic s1_selftest_q, s1_bank_q, s1_stream_q;
  logic [MAX_PARTITIONS-1:0] s1_used_q, s2_used_q;
  logic [PART_W-1:0] s1_phase_q, s2_phase_q;
  logic [BIN_W-1:0] s1_count_q;
  logic s2_selftest_q, s3_selftest_q;
  lbf_cplx_pair_t s1_data_q, s2_data_q;
  lbf_cplx_t [MAX_PARTITIONS-1:0] s3_x_q[2];
  logic [WORD_W-1:0] mem_rdata[2][MAX_PARTITIONS];

  logic tag_valid_q[TAG_STAGES];
  lbf_blk_tag_t tag_q[TAG_STAGES];

  assign in_start = in_valid_i && in_tag_i.sop;

  // BLOCK PARAMETERS
  assign partitions_m1 = in_start ? desc_i[in_tag_i.slot].entry.partitions_m1 : blk_partitions_m1_q;
  assign bank = in_start ? desc_i[in_tag_i.slot].bank : blk_bank_q;

  // Partition p needs p < P and p <= j, so a line never reads its predecessor.
  assign used[0] = 1'b1;
  for (genvar p = 1; p < MAX_PARTITIONS; p++) begin : gen_used
    assign used[p] = (PART_W'(p) <= partitions_m1) && (BLOCK_INDEX_W'(p) <= in_tag_i.block);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_partitions_m1_q <= '0;
      blk_bank_q <= BANK_0;
    end else if (in_start) begin
      blk_partitions_m1_q <= partitions_m1;
      blk_bank_q <= bank;
    end
  end

  // TAG PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '{default: 1'b0};
      tag_q <= '{default: '0};
    end else begin
      tag_valid_q[0] <= in_valid_i;
      tag_q[0] <= in_tag_i;
      for (int i = 1; i < TAG_STAGES; i++) begin
        tag_valid_q[i] <= tag_valid_q[i-1];
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  assign out_valid_o = tag_valid_q[TAG_STAGES-1];
  assign out_tag_o   = tag_q[TAG_STAGES-1];

  // STAGE 1: REQUESTS AND DELAY-LINE ACCESS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_selftest_q <= 1'b0;
      s1_bank_q <= 1'b0;
      s1_stream_q <= 1'b0;
      s1_used_q <= '0;
      s1_phase_q <= '0;
      s1_count_q <= '0;
    end else if (in_valid_i) begin
      s1_selftest_q <= (bank == BANK_SELFTEST);
      s1_bank_q <= (bank == BANK_1);
      s1_stream_q <= in_tag_i.stream;
      s1_used_q <= used;
      s1_phase_q <= in_tag_i.block[PART_W-1:0];
      s1_count_q <= in_tag_i.sop ? '0 : s1_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_data_q <= in_data_i;
  end

  assign coef_req_valid_o = tag_valid_q[0] && !s1_selftest_q;
  assign coef_req_bank_o  = s1_bank_q;
  assign coef_req_bin_o   = bitrev7(s1_count_q);

  // Block j writes slot j mod 4 and reads partition p from slot (j - p) mod 4.
  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
    for (genvar slot = 0; slot < MAX_PARTITIONS; slot++) begin : gen_slot
      logic write;
      logic [PART_W-1:0] age;

      assign write = (s1_phase_q == PART_W'(slot));
      assign age   = s1_phase_q - PART_W'(slot);

      lbf_sram_1p #(
          .DEPTH(2 * BLOCK_LEN),
          .WIDTH(WORD_W)
      ) u_slot (
          .clk_i  (clk_i),
          .req_i  (tag_valid_q[0] && (write || s1_used_q[age])),
          .we_i   (write),
          .addr_i ({s1_stream_q, s1_count_q}),
          .wdata_i(s1_data_q[lane]),
          .rdata_o(mem_rdata[lane][slot])
      );
    end
  end

  // STAGE 2: PARTITION SELECT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_used_q <= '0;
      s2_phase_q <= '0;
      s2_selftest_q <= 1'b0;
      s3_selftest_q <= 1'b0;
    end else begin
      s2_used_q <= s1_used_q;
      s2_phase_q <= s1_phase_q;
      s2_selftest_q <= s1_selftest_q;
      s3_selftest_q <= s2_selftest_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_data_q <= s1_data_q;
    for (int lane = 0; lane < 2; lane++) begin
      s3_x_q[lane][0] <= s2_used_q[0] ? s2_data_q[lane] : '0;
      for (int p = 1; p < MAX_PARTITIONS; p++) begin
        s3_x_q[lane][p] <= s2_used_q[p] ? mem_rdata[lane][s2_phase_q-PART_W'(p)] : '0;
      end
    end
  end

  // STAGE 3 TO 7: FIR
  for (genvar lane = 0; lane < 2; lane++) begin : gen_fir
    lbf_specfilt_fir u_fir (
        .clk_i (clk_i),
        .x_i   (s3_x_q[lane]),
        .coef_i(coef_i[lane]),
        .unit_i(s3_selftest_q),
        .y_o   (out_data_o[lane])
    );
  end

  // ASSERTIONS
  `LBF_ASSERT(
      a_in_block_len,
      in_start |=> (in_valid_i && !in_tag_i.sop && !in_tag_i.eop) [* 126] ##1
                  (in_valid_i && in_tag_i.eop && !in_tag_i.sop))
  `LBF_ASSERT(a_in_block_start, in_valid_i && !$past(in_valid_i) |-> in_tag_i.sop)
  `LBF_ASSERT(a_in_after_eop, in_valid_i && in_tag_i.eop |=> !in_valid_i || in_tag_i.sop)
  `LBF_ASSERT(a_in_block_fields, in_valid_i && !in_tag_i.sop |-> $stable(in_tag_i.block) && $stable
                                 (in_tag_i.stream) && $stable(in_tag_i.slot))
  `LBF_ASSERT(a_request_pairs, coef_req_valid_o |-> tag_valid_q[0])
  `LBF_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `LBF_ASSERT_KNOWN_IF(a_s1_data_known, tag_valid_q[0], s1_data_q)

endmodule
