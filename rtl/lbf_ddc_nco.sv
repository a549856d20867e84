// Quadrature NCO: line-relative phase, 12-bit quantization and the quarter-wave table.
module lbf_ddc_nco
  import lbf_pkg::*;
  import lbf_ddc_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input logic valid_i,
    input logic [INDEX_W-1:0] index_i,
    input logic [15:0] step_i,
    output logic signed [15:0] cos_o,
    output logic signed [15:0] nsin_o  // minus sine, for the lower sideband
);

  `include "lbf_assert.svh"

  localparam int unsigned QUARTER_W = NCO_PHASE_W - 2;

  function automatic logic signed [15:0] table_sine(logic [NCO_PHASE_W-1:0] u);
    logic [QUARTER_W:0] index;
    logic [14:0] magnitude;
    index = u[QUARTER_W] ? (QUARTER_W + 1)'(1 << QUARTER_W) - {1'b0, u[QUARTER_W-1:0]} :
        {1'b0, u[QUARTER_W-1:0]};
    magnitude = lbf_ddc_quarter_sine(index);
    return u[NCO_PHASE_W-1] ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
  endfunction

  // PHASE, tick cycle
  // The phase is the product of index and step, so it restarts at every line without state.
  logic [15:0] phase_q;

  always_ff @(posedge clk_i) begin
    if (tb_i.tick && valid_i) phase_q <= 16'(index_i * step_i);
  end

  // TABLE, second cycle
  logic [15:0] rounded;
  logic [NCO_PHASE_W-1:0] u;
  logic signed [15:0] sine, cosine;

  assign rounded = phase_q + 16'd8;
  assign u = NCO_PHASE_W'(rounded >> (16 - NCO_PHASE_W));
  assign sine = table_sine(u);
  assign cosine = table_sine(u + NCO_PHASE_W'(1 << QUARTER_W));

  always_ff @(posedge clk_i) begin
    if (!tb_i.tick) begin
      cos_o  <= cosine;
      nsin_o <= -sine;
    end
  end

  logic unused_period;
  assign unused_period = ^tb_i.period;

  // ASSERTIONS
  `LBF_ASSERT(a_valid_on_tick, valid_i |-> tb_i.tick)
  `LBF_ASSERT(a_cos_range, $past(!tb_i.tick) |-> cos_o != 16'sh8000)
  `LBF_ASSERT(a_sin_range, $past(!tb_i.tick) |-> nsin_o != 16'sh8000)

endmodule
