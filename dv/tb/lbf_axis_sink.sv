// AXI4-Stream sink with random backpressure and a beat log.
module lbf_axis_sink
  import lbf_pkg::*;
#(
    parameter string FILE_NAME = "packets.txt"
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [AXIS_W-1:0] tdata_i,
    input  logic              tvalid_i,
    output logic              tready_o,
    input  logic              tlast_i,
    input  logic              tuser_i
);

  int unsigned percent;
  int unsigned state;  // xorshift32
  int          log_file;

  // STATISTICS
  longint unsigned cycles;
  longint unsigned stall_cycles;  // ready low
  longint unsigned beats;
  longint unsigned packets;
  int unsigned     errors;

  logic [AXIS_W-1:0] held_data;
  logic              held_last;
  logic              held_user;
  logic              held;

  initial begin
    percent = 100;
    state = 32'h1234_5678;
    tready_o = 1'b0;
    cycles = 0;
    stall_cycles = 0;
    beats = 0;
    packets = 0;
    errors = 0;
    held = 1'b0;
    log_file = $fopen(FILE_NAME, "w");
    if (log_file == 0) $fatal(1, "cannot open %s", FILE_NAME);
  end

  final if (log_file != 0) $fclose(log_file);

  // The cycle and stall counts restart, so they describe the latest setting.
  task automatic configure(input int unsigned ready_percent, input int unsigned seed);
    percent = ready_percent;
    state = (seed == 0) ? 32'h1234_5678 : seed;
    cycles = 0;
    stall_cycles = 0;
  endtask

  task automatic mark(input string text);
    $fdisplay(log_file, "# %s", text);
  endtask

  function automatic int unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  // READY AND CAPTURE
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      cycles++;
      if (!tready_o) stall_cycles++;

      // A beat offered and not taken must stay put.
      if (held && (tvalid_i !== 1'b1 || tdata_i !== held_data || tlast_i !== held_last ||
                   tuser_i !== held_user)) begin
        $error("axis sink: beat withdrawn or changed while stalled");
        errors++;
      end
      if ($isunknown(tvalid_i)) begin
        $error("axis sink: tvalid unknown");
        errors++;
      end

      if (tvalid_i === 1'b1 && tready_o) begin
        if ($isunknown({tdata_i, tlast_i, tuser_i})) begin
          $error("axis sink: unknown beat %h", tdata_i);
          errors++;
        end
        $fdisplay(log_file, "%016h %0d %0d", tdata_i, tlast_i, tuser_i);
        beats++;
        if (tlast_i) packets++;
      end
      held = (tvalid_i === 1'b1) && !tready_o;
      held_data = tdata_i;
      held_last = tlast_i;
      held_user = tuser_i;
    end else begin
      held = 1'b0;
    end
    tready_o <= (percent >= 100) ? 1'b1 : ((next_random() % 100) < percent);
  end

endmodule
