// Miter of the CRC register with a data stage and its copy with mutant M424, and the contract
// of the bank check that reads it.
`ifdef TASK_MITER
module lbf_crc32_miter (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         init_i,
    input logic         valid_i,
    input logic [127:0] data_i,
    input logic [ 31:0] xor_i
);

  // RESET AT THE START
  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!(init_i && valid_i));
  end

  // ORIGINAL AND MUTANT
  logic [31:0] gold_state, gate_state;

  lbf_crc32 #(
      .DATA_W    (128),
      .DATA_STAGE(1'b1)
  ) gold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .valid_i(valid_i),
      .data_i (data_i),
      .xor_i  (xor_i),
      .state_o(gold_state)
  );

  lbf_crc32_mutant #(
      .DATA_W    (128),
      .DATA_STAGE(1'b1)
  ) gate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .valid_i(valid_i),
      .data_i (data_i),
      .xor_i  (xor_i),
      .state_o(gate_state)
  );

  // EQUAL FROM THE FIRST INIT
  logic seen_init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seen_init_q <= 1'b0;
    else if (init_i) seen_init_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni && seen_init_q) begin
      assert (gold.gen_data_stage.valid_q == gate.gen_data_stage.valid_q);
      if (gold.gen_data_stage.valid_q) begin
        assert (gold.gen_data_stage.term_q == gate.gen_data_stage.term_q);
      end
      assert (gold_state == gate_state);
    end
  end

endmodule
`endif

`ifdef TASK_CONTRACT
module lbf_control_crc_contract
  import lbf_pkg::*;
  import lbf_control_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic run_i,
    input logic stall_i,
    input logic prefix_valid_i,
    input logic [ROW_W-1:0] prefix_data_i,
    input logic [ROW_W-1:0] spec_data_i[2]
);

  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  logic done;
  logic [31:0] crc;

  lbf_control_crc #(
      .NUM_CHANNELS(16)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .run_i         (run_i),
      .stall_i       (stall_i),
      .prefix_issue_o(),
      .prefix_table_o(),
      .prefix_row_o  (),
      .prefix_valid_i(prefix_valid_i),
      .prefix_data_i (prefix_data_i),
      .spec_issue_o  (),
      .spec_bin_o    (),
      .spec_data_i   (spec_data_i),
      .done_o        (done),
      .crc_o         (crc)
  );

  // DONE ONLY AFTER A START
  // The start is the init of the main CRC register, and the phase leaves idle only on it.
  logic seen_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seen_start_q <= 1'b0;
    else if (start_i) seen_start_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      if (dut.phase_q != 3'd0) assert (seen_start_q);
      if (done) assert (seen_start_q);
    end
  end

  logic unused_crc;
  assign unused_crc = ^crc;

endmodule
`endif
