// Reflected IEEE 802.3 CRC-32 register taking DATA_W bits per cycle, bit 0 first.
`include "lbf_assert.svh"

module lbf_crc32 #(
    parameter int unsigned DATA_W = 128,
    parameter logic [31:0] INIT = '1,
    parameter bit DATA_STAGE = 1'b0  // register the data term, one more cycle per step
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              init_i,
    input  logic              valid_i,
    input  logic [DATA_W-1:0] data_i,
    input  logic [      31:0] xor_i,    // added to the state after the step
    output logic [      31:0] state_o
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;

  typedef logic [31:0][DATA_W-1:0] data_masks_t;
  typedef logic [31:0][31:0] state_masks_t;

  function automatic logic [31:0] crc_step(logic [31:0] crc, logic [DATA_W-1:0] data);
    logic [31:0] next;
    next = crc;
    for (int i = 0; i < DATA_W; i++) begin
      if (next[0] ^ data[i]) begin
        next = (next >> 1) ^ POLY;
      end else begin
        next = next >> 1;
      end
    end
    return next;
  endfunction

  // The step is linear, so each next-state bit is the parity of a fixed set of state and
  // data bits. The sets are built here from unit vectors and reduced as balanced trees.
  function automatic data_masks_t data_masks();
    data_masks_t masks;
    logic [31:0] column;
    for (int k = 0; k < DATA_W; k++) begin
      column = crc_step('0, DATA_W'(1) << k);
      for (int j = 0; j < 32; j++) begin
        masks[j][k] = column[j];
      end
    end
    return masks;
  endfunction

  function automatic state_masks_t state_masks();
    state_masks_t masks;
    logic [31:0] column;
    for (int k = 0; k < 32; k++) begin
      column = crc_step(32'(1) << k, '0);
      for (int j = 0; j < 32; j++) begin
        masks[j][k] = column[j];
      end
    end
    return masks;
  endfunction

  localparam data_masks_t DATA_MASKS = data_masks();
  localparam state_masks_t STATE_MASKS = state_masks();

  // DATA AND STATE TERMS
  logic [31:0] state_q;
  logic [31:0] data_term;
  logic [31:0] state_term;

  always_comb begin
    for (int j = 0; j < 32; j++) begin
      data_term[j]  = ^(data_i & DATA_MASKS[j]);
      state_term[j] = ^(state_q & STATE_MASKS[j]);
    end
  end

  // STEP
  logic step_valid;
  logic [31:0] step_term;

  if (DATA_STAGE) begin : gen_data_stage
    logic valid_q;
    logic [31:0] term_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_i && !init_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        term_q <= data_term ^ xor_i;
      end
    end

    assign step_valid = valid_q;
    assign step_term  = term_q;
  end else begin : gen_direct
    assign step_valid = valid_i;
    assign step_term  = data_term ^ xor_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INIT;
    end else if (init_i) begin
      state_q <= INIT;  // also drops a step still in the data stage from an aborted run
    end else if (step_valid) begin
      state_q <= state_term ^ step_term;
    end
  end

  assign state_o = state_q;

  // ASSERTIONS
  `LBF_ASSERT(init_not_with_data, !(init_i && valid_i))
  `LBF_ASSERT_KNOWN(valid_known, valid_i)

endmodule
