// Transmit sequencer: fires scheduled by sample period or by cycle.
module lbf_tx_bfm
  import lbf_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    strobe_next_i,  // the coming cycle is a strobe cycle
    input  longint                  period_next_i,  // its period number
    input  longint unsigned         cycle_next_i,   // its cycle number
    output logic                    tx_fire_o,
    output logic [LINE_INDEX_W-1:0] tx_line_o
);

  logic [LINE_INDEX_W-1:0] by_period[longint];
  logic [LINE_INDEX_W-1:0] by_cycle[longint unsigned];
  int unsigned             fires;

  initial begin
    tx_fire_o = 1'b0;
    tx_line_o = '0;
    fires = 0;
  end

  task automatic schedule(input longint period, input logic [LINE_INDEX_W-1:0] line);
    by_period[period] = line;
  endtask

  task automatic schedule_cycle(input longint unsigned cycle,
                                input logic [LINE_INDEX_W-1:0] line);
    by_cycle[cycle] = line;
  endtask

  task automatic clear();
    by_period.delete();
    by_cycle.delete();
  endtask

  always @(posedge clk_i) begin
    tx_fire_o <= 1'b0;
    if (by_cycle.exists(cycle_next_i)) begin
      tx_fire_o <= 1'b1;
      tx_line_o <= by_cycle[cycle_next_i];
      by_cycle.delete(cycle_next_i);
      fires++;
    end else if (strobe_next_i && by_period.exists(period_next_i)) begin
      tx_fire_o <= 1'b1;
      tx_line_o <= by_period[period_next_i];
      by_period.delete(period_next_i);
      fires++;
    end
  end

endmodule
