// Records every delay the delay generator applies, one binary record per sample period.
module lbf_delay_monitor
  import lbf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic dg_fill_i,
    input logic dg_valid_i,
    input lbf_tag_t dg_tag_i,
    input logic [BASE_W-1:0] dg_base_i[NUM_CHANNELS],
    input lbf_tap_sel_t dg_tap_i[NUM_CHANNELS][NUM_BEAMS]
);

  // Record layout, little-endian 32-bit words:
  //   tag {slot 31:30, first 29, last 28, fill 27, index 12:0}, fire period F, period,
  //   NUM_CHANNELS words base - F, NUM_CHANNELS x NUM_BEAMS words {mute 7, offset 6:4, phase 3:0}
  int fd;
  string path;
  longint records;

  initial begin
    fd = 0;
    records = 0;
    if ($value$plusargs("delay_file=%s", path)) begin
      fd = $fopen(path, "wb");
      if (fd == 0) $fatal(1, "delay monitor: cannot open %s", path);
    end
  end

  // A block reset that starts low in simulation reaches the flops only at the first edge, so
  // nothing is recorded in reset.
  always @(posedge clk_i) begin
    // Fill periods are recorded too, marked in the tag, to check the window fill contract.
    if (fd != 0 && rst_ni && (dg_valid_i || (dg_fill_i && tb_i.tick))) begin
      logic [PERIOD_W-1:0] fire;
      fire = desc_i[dg_tag_i.slot].fire_period;
      $fwrite(fd, "%u", {dg_tag_i.slot, dg_tag_i.first, dg_tag_i.last, !dg_valid_i, 14'd0,
                         dg_tag_i.index});
      $fwrite(fd, "%u", fire);
      $fwrite(fd, "%u", tb_i.period);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        // The base is the period modulo 2^BASE_W, and base - F lies in [-2^13, 3 x 2^13)
        $fwrite(fd, "%u", PERIOD_W'(BASE_W'(dg_base_i[c] - BASE_W'(fire) + BASE_W'(2 ** 13))) -
                PERIOD_W'(2 ** 13));
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int b = 0; b < NUM_BEAMS; b++) begin
          $fwrite(fd, "%u", {24'd0, dg_tap_i[c][b]});
        end
      end
      records++;
    end
  end

  final begin
    if (fd != 0) begin
      $fclose(fd);
      $display("delay monitor: %0d records in %s", records, path);
    end
  end

endmodule

bind lbf_top lbf_delay_monitor #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_delay_monitor (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .tb_i      (tb),
    .desc_i    (desc),
    .dg_fill_i (dg_fill),
    .dg_valid_i(dg_valid),
    .dg_tag_i  (dg_tag),
    .dg_base_i (dg_base),
    .dg_tap_i  (dg_tap)
);
