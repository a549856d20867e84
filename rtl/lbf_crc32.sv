// Reflected IEEE 802.3 CRC-32 register taking DATA_W bits per cycle, bit 0 first.
`include "lbf_assert.svh"

module lbf_crc32 #(
    parameter int unsigned DATA_W = 128,
    parameter logic [31:0] INIT = '1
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

  logic [31:0] state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INIT;
    end else if (init_i) begin
      state_q <= INIT;
    end else if (valid_i) begin
      state_q <= crc_step(state_q, data_i) ^ xor_i;
    end
  end

  assign state_o = state_q;

  // ASSERTIONS
  `LBF_ASSERT(init_not_with_data, !(init_i && valid_i))
  `LBF_ASSERT_KNOWN(valid_known, valid_i)

endmodule
