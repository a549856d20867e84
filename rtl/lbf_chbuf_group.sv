// One SRAM group of the channel buffer: eight channels, staging, schedule and row fetch.
module lbf_chbuf_group
  import lbf_pkg::*;
#(
    localparam int unsigned GROUP_SIZE = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tick_change_i,  // the tick changes at the next edge
    input logic phase1_i,
    input logic gather_i,  // phase-1 cycle with a base to serve
    input logic [BASE_W-1:0] period_change_i,  // period bits that change at the next edge
    input logic [BUF_ADDR_W:0] history_i,
    input logic sample_valid_i,
    input logic [BUF_ADDR_W-1:0] sample_position_i,
    input logic signed [SAMPLE_W-1:0] sample_i[GROUP_SIZE],
    input logic active_i,  // line or fill, valid in tick cycles
    input logic [GROUP_SIZE-1:0] restart_i,
    input logic [BASE_W-1:0] base_i[GROUP_SIZE],
    output logic signed [SAMPLE_W-1:0] window_o[GROUP_SIZE][WINDOW_LEN],
    output logic [GROUP_SIZE-1:0] miss_o
);

  `include "lbf_assert.svh"

  localparam int unsigned GROUP_INDEX_W = $clog2(GROUP_SIZE);
  localparam int unsigned LANE_W = $clog2(WINDOW_LEN);
  localparam int unsigned WINDOW_ROWS = 3;  // rows held by each channel window
  localparam int unsigned ROWS_W = $clog2(WINDOW_ROWS + 1);
  localparam int unsigned ROW_W = WINDOW_LEN * SAMPLE_W;
  localparam int unsigned ROW_ADDR_W = BUF_ADDR_W - LANE_W;  // row address inside a channel
  localparam int unsigned LOW_W = 64;
  localparam int unsigned HIGH_W = ROW_W - LOW_W;
  localparam int unsigned STAGE_LEN = WINDOW_LEN - 1;
  localparam logic [BASE_W-1:0] ROW_LEN = BASE_W'(WINDOW_LEN);
  localparam int unsigned NEXT_W = BUF_ADDR_W + 1;
  localparam logic signed [NEXT_W-1:0] FETCH_LEAD = NEXT_W'(2 * WINDOW_LEN);  // base to next row

  // TICK AND PERIOD COPIES
  // The group keeps its own tick and period, so the time base drives no group logic. Each
  // copy toggles the bits that change at the next edge, which keeps it from being merged
  // with the other groups' copies.
  logic tick;
  logic [BASE_W-1:0] period_q;  // period modulo 2^BASE_W

  lbf_tick_copy u_tick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .change_i(tick_change_i),
      .tick_o  (tick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) period_q <= '0;
    else period_q <= period_q ^ period_change_i;
  end

  // WRITE STAGING
  // Channel i collects positions 8 R + i to 8 R + i + 6 of its row at offsets 0 to 6. The
  // row is written in the cycle its last position arrives, straight from the input.
  logic signed [SAMPLE_W-1:0] staging_q[GROUP_SIZE][STAGE_LEN];
  logic [ROW_W-1:0] channel_row[GROUP_SIZE];

  for (genvar i = 0; i < GROUP_SIZE; i++) begin : gen_staging
    logic [LANE_W-1:0] stage_offset;

    assign stage_offset = LANE_W'(sample_position_i[LANE_W-1:0] - LANE_W'(i));

    always_ff @(posedge clk_i) begin
      if (sample_valid_i) begin
        for (int k = 0; k < STAGE_LEN; k++) begin
          if (stage_offset == LANE_W'(k)) begin
            staging_q[i][k] <= sample_i[i];
          end
        end
      end
    end

    for (genvar j = 0; j < WINDOW_LEN; j++) begin : gen_lane
      localparam int unsigned K = (j + WINDOW_LEN - i) % WINDOW_LEN;
      if (K == STAGE_LEN) begin : gen_last
        assign channel_row[i][j*SAMPLE_W+:SAMPLE_W] = sample_i[i];
      end else begin : gen_staged
        assign channel_row[i][j*SAMPLE_W+:SAMPLE_W] = staging_q[i][K];
      end
    end
  end

  // WRITE SLOT
  logic [GROUP_INDEX_W-1:0] write_index;
  logic [ROW_ADDR_W-1:0] write_row_addr;
  logic [BUF_ADDR_W-1:0] write_addr;
  logic [ROW_W-1:0] write_row;

  assign write_index = GROUP_INDEX_W'(sample_position_i[LANE_W-1:0] + 1'b1);
  assign write_row_addr = ROW_ADDR_W'((sample_position_i - BUF_ADDR_W'(STAGE_LEN)) >> LANE_W);
  assign write_addr = {write_index, write_row_addr};
  assign write_row = channel_row[write_index];

  // FETCH DECISION
  // Decided in the tick cycle of the channel's slot and applied together with the row one
  // period later, so the gather never sees a state that its rows do not match yet.
  // The next row is kept modulo 2^NEXT_W and placed next to the base. A channel whose next
  // row has fallen behind the base's row restarts there, because rows before the base are
  // never read again. The next row then stays within 24 positions of the base and the
  // modulo arithmetic is exact.
  logic [NEXT_W-1:0] next[GROUP_SIZE];
  logic [ROWS_W-1:0] valid_rows[GROUP_SIZE];
  logic [GROUP_INDEX_W-1:0] slot_index;
  logic [BASE_W-1:0] slot_base;
  logic signed [NEXT_W-1:0] restart_lead;  // row start minus base, -7 to 0
  logic signed [NEXT_W-1:0] next_lead;
  logic behind;
  logic slot_restart;
  logic [NEXT_W-1:0] row_start;
  logic [NEXT_W-1:0] fetch_next;
  logic signed [NEXT_W-1:0] lead;
  logic [BASE_W-1:0] written_age;
  logic fetch;

  assign slot_index = period_q[GROUP_INDEX_W-1:0];
  assign slot_base = base_i[slot_index];
  assign restart_lead = -signed'(NEXT_W'(LANE_W'(slot_base[LANE_W-1:0] - slot_index)));
  assign next_lead = signed'(next[slot_index] - slot_base[NEXT_W-1:0]);
  assign behind = next_lead < restart_lead;
  assign slot_restart = restart_i[slot_index] || behind;
  assign row_start = slot_base[NEXT_W-1:0] + restart_lead;
  assign fetch_next = slot_restart ? row_start : next[slot_index];
  assign lead = slot_restart ? restart_lead : next_lead;
  assign written_age = period_q - slot_base - {{(BASE_W - NEXT_W) {lead[NEXT_W-1]}}, lead};
  assign fetch = tick && active_i && !written_age[BASE_W-1] && written_age >= ROW_LEN &&
      (slot_restart || valid_rows[slot_index] != ROWS_W'(WINDOW_ROWS) || lead <= FETCH_LEAD);

  logic pending_q;
  logic pending_fetch_q;
  logic pending_restart_q;
  logic [GROUP_INDEX_W-1:0] pending_index_q;
  logic [NEXT_W-1:0] pending_next_q;
  logic [ROW_ADDR_W-1:0] pending_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_fetch_q <= 1'b0;
      pending_restart_q <= 1'b0;
      pending_index_q <= '0;
      pending_next_q <= '0;
      pending_row_q <= '0;
    end else if (tick) begin
      pending_q <= active_i;
      pending_fetch_q <= fetch;
      pending_restart_q <= active_i && slot_restart;
      pending_index_q <= slot_index;
      pending_next_q <= fetch ? fetch_next + NEXT_W'(WINDOW_LEN) : fetch_next;
      pending_row_q <= fetch_next[LANE_W+:ROW_ADDR_W];
    end
  end

  // ROW ENTRY
  // Marks the phase-1 cycle after a fetched row entered its channel's window.
  logic shifted_q;
  logic [GROUP_INDEX_W-1:0] shifted_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifted_q <= 1'b0;
      shifted_index_q <= '0;
    end else begin
      shifted_q <= tick && pending_q && pending_fetch_q;
      shifted_index_q <= pending_index_q;
    end
  end

  // SRAM
  logic ram_req;
  logic ram_we;
  logic [BUF_ADDR_W-1:0] ram_addr;
  logic [ROW_W-1:0] ram_rdata;
  logic signed [SAMPLE_W-1:0] read_row[WINDOW_LEN];

  assign ram_we   = sample_valid_i;
  assign ram_req  = sample_valid_i || (phase1_i && pending_fetch_q);
  assign ram_addr = ram_we ? write_addr : {pending_index_q, pending_row_q};

  lbf_sram_1p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(LOW_W)
  ) u_ram_low (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(write_row[LOW_W-1:0]),
      .rdata_o(ram_rdata[LOW_W-1:0])
  );

  lbf_sram_1p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(HIGH_W)
  ) u_ram_high (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(write_row[ROW_W-1:LOW_W]),
      .rdata_o(ram_rdata[ROW_W-1:LOW_W])
  );

  for (genvar j = 0; j < WINDOW_LEN; j++) begin : gen_read_lane
    assign read_row[j] = ram_rdata[j*SAMPLE_W+:SAMPLE_W];
  end

  // CHANNEL WINDOWS
  for (genvar i = 0; i < GROUP_SIZE; i++) begin : gen_window
    logic update;

    assign update = tick && pending_q && pending_index_q == GROUP_INDEX_W'(i);

    lbf_chbuf_window #(
        .INDEX(i)
    ) u_window (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .phase1_i        (phase1_i),
        .gather_i        (gather_i),
        .base_i          (base_i[i]),
        .period_i        (period_q),
        .history_i       (history_i),
        .update_i        (update),
        .update_fetch_i  (update && pending_fetch_q),
        .update_restart_i(update && pending_restart_q),
        .update_next_i   (pending_next_q),
        .shifted_i       (shifted_q && shifted_index_q == GROUP_INDEX_W'(i)),
        .row_i           (read_row),
        .next_o          (next[i]),
        .rows_o          (valid_rows[i]),
        .window_o        (window_o[i]),
        .miss_o          (miss_o[i])
    );
  end

  // ASSERTIONS
  `LBF_ASSERT(a_write_in_tick, sample_valid_i |-> tick)
  `LBF_ASSERT(a_read_in_phase1, (ram_req && !ram_we) |-> !tick)
  `LBF_ASSERT(a_write_slot_owner, sample_valid_i |-> write_index == slot_index)
  `LBF_ASSERT(a_read_slot_owner, (ram_req && !ram_we) |-> pending_index_q == slot_index)
  `LBF_ASSERT(a_fetch_aligned, fetch |-> fetch_next[LANE_W-1:0] == slot_index)

  // WRITE DATA CHECK
  // The row written at position p holds positions p - 7 to p, and the first rows after reset
  // carry staging slots that no sample has filled yet. Until it saturates the history is
  // p + 1 at a write, so the lane at offset k of its channel, position p - 7 + k, is checked
  // once the history exceeds 7 - k.
  `LBF_ASSERT(a_history_position,
              sample_valid_i && history_i != (BUF_ADDR_W + 1)'(BUF_DEPTH) |->
              history_i == (BUF_ADDR_W + 1)'(sample_position_i) + 1'b1)

  for (genvar j = 0; j < WINDOW_LEN; j++) begin : gen_write_check
    `LBF_ASSERT_KNOWN_IF(
        a_write_lane_known,
        sample_valid_i &&
            history_i > (BUF_ADDR_W + 1)'(STAGE_LEN - LANE_W'(LANE_W'(j) - write_index)),
        write_row[j*SAMPLE_W+:SAMPLE_W])
  end

endmodule
