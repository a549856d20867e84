// Three-row window of one channel and the 8-sample window selection.
module lbf_chbuf_window
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic gather_i,  // phase-1 cycle with a base to serve
    input logic [PERIOD_W-1:0] base_i,
    input logic [PERIOD_W-1:0] period_i,
    input logic [BUF_ADDR_W:0] history_i,
    input logic update_i,
    input logic update_fetch_i,
    input logic update_restart_i,
    input logic [PERIOD_W-1:0] update_next_i,
    input logic signed [SAMPLE_W-1:0] row_i[WINDOW_LEN],
    output logic [PERIOD_W-1:0] next_o,
    output logic [1:0] rows_o,
    output logic signed [SAMPLE_W-1:0] window_o[WINDOW_LEN],
    output logic miss_o
);

  `include "lbf_assert.svh"

  localparam int unsigned ROWS = 3;
  localparam int unsigned LANE_W = $clog2(WINDOW_LEN);
  localparam int unsigned OFFSET_W = 5;  // base offset from the oldest row, 0 to 16
  localparam logic [PERIOD_W-1:0] NEWEST_AGE = PERIOD_W'(2 * WINDOW_LEN);  // newest readable base, periods old
  localparam logic [PERIOD_W-1:0] SPAN = PERIOD_W'(ROWS * WINDOW_LEN);

  // ROW STATE
  logic signed [SAMPLE_W-1:0] rows_q[ROWS][WINDOW_LEN];
  logic [PERIOD_W-1:0] next_q;  // first position of the next row to fetch
  logic [1:0] valid_rows_q;
  logic [1:0] valid_rows_d;

  always_comb begin
    valid_rows_d = valid_rows_q;
    if (update_restart_i) begin
      valid_rows_d = '0;
    end
    if (update_fetch_i && valid_rows_d != 2'(ROWS)) begin
      valid_rows_d = valid_rows_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      valid_rows_q <= '0;
    end else if (update_i) begin
      next_q <= update_next_i;
      valid_rows_q <= valid_rows_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_i && update_fetch_i) begin
      rows_q[0] <= rows_q[1];
      rows_q[1] <= rows_q[2];
      rows_q[2] <= row_i;
    end
  end

  assign next_o = next_q;
  assign rows_o = valid_rows_q;

  // READABLE RANGE AND ROW COVERAGE
  logic [PERIOD_W-1:0] age;  // period minus base
  logic [PERIOD_W-1:0] offset;  // base minus first position of the oldest row
  logic [PERIOD_W-1:0] first_valid;  // first covered offset
  logic readable;
  logic covered;

  assign age = period_i - base_i;
  assign offset = base_i - next_q + SPAN;
  assign first_valid = SPAN - PERIOD_W'({valid_rows_q, 3'b000});
  assign readable = age >= NEWEST_AGE && age <= PERIOD_W'(history_i);
  assign covered = offset >= first_valid && offset <= SPAN - PERIOD_W'(WINDOW_LEN);

  // LANE SELECTION
  // Bank j holds the one window position congruent to j mod 8. Pick its row from the
  // offset, then rotate the banks into window order.
  logic [LANE_W-1:0] rotate;
  logic signed [SAMPLE_W-1:0] bank_sample[WINDOW_LEN];
  logic signed [SAMPLE_W-1:0] window_d[WINDOW_LEN];

  assign rotate = base_i[LANE_W-1:0];

  always_comb begin
    for (int j = 0; j < WINDOW_LEN; j++) begin
      logic [  LANE_W-1:0] lane_offset;
      logic [OFFSET_W-1:0] row_select;
      lane_offset = LANE_W'(j) - rotate;
      row_select  = (offset[OFFSET_W-1:0] + OFFSET_W'(lane_offset)) >> LANE_W;
      case (row_select)
        OFFSET_W'(0): bank_sample[j] = rows_q[0][j];
        OFFSET_W'(1): bank_sample[j] = rows_q[1][j];
        default: bank_sample[j] = rows_q[2][j];
      endcase
    end
    for (int k = 0; k < WINDOW_LEN; k++) begin
      window_d[k] = bank_sample[LANE_W'(rotate+LANE_W'(k))];
    end
  end

  // OUTPUT
  logic signed [SAMPLE_W-1:0] window_q[WINDOW_LEN];
  logic miss_q;

  always_ff @(posedge clk_i) begin
    if (gather_i) begin
      for (int k = 0; k < WINDOW_LEN; k++) begin
        window_q[k] <= (readable && covered) ? window_d[k] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_q <= 1'b0;
    end else if (gather_i) begin
      miss_q <= !(readable && covered);
    end
  end

  assign window_o = window_q;
  assign miss_o   = miss_q;

  // ASSERTIONS
  `LBF_ASSERT(a_readable_is_covered, (gather_i && readable) |-> covered)
  `LBF_ASSERT(a_fetch_with_update, update_fetch_i |-> update_i)

endmodule
