// Records the beam sums and the front-end line status as text.
module lbf_sum_monitor
  import lbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lbf_timebase_t tb_i,
    input lbf_desc_t desc_i[NUM_SLOTS],
    input logic bf_valid_i,
    input lbf_tag_t bf_tag_i,
    input logic [NUM_BEAMS-1:0][SUM_W-1:0] bf_sum_i,
    input logic fe_status_valid_i,
    input logic [SLOT_W-1:0] fe_status_slot_i,
    input lbf_line_status_t fe_status_i
);

  // Lines:
  //   sum PERIOD FIRE LINE SLOT INDEX FIRST LAST SUM0 SUM1 SUM2 SUM3
  //   status PERIOD FIRE LINE SLOT MASKED TRK_FAULT CASCADE_LATE
  // Numbers in decimal except the 24-bit sums, which are hex.
  int fd;
  string path;

  initial begin
    fd = 0;
    if ($value$plusargs("sum_file=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "sum monitor: cannot open %s", path);
    end
  end

  // A block reset that starts low in simulation reaches the flops only at the first edge, so
  // nothing is recorded in reset.
  always @(posedge clk_i) begin
    if (fd != 0 && rst_ni && bf_valid_i) begin
      $fwrite(fd, "sum %0d %0d %0d %0d %0d %0d %0d %06x %06x %06x %06x\n", tb_i.period,
              desc_i[bf_tag_i.slot].fire_period, desc_i[bf_tag_i.slot].line_index, bf_tag_i.slot,
              bf_tag_i.index, bf_tag_i.first, bf_tag_i.last, bf_sum_i[0], bf_sum_i[1], bf_sum_i[2],
              bf_sum_i[3]);
    end
    if (fd != 0 && rst_ni && fe_status_valid_i) begin
      $fwrite(fd, "status %0d %0d %0d %0d %0d %0d %0d\n", tb_i.period,
              desc_i[fe_status_slot_i].fire_period, desc_i[fe_status_slot_i].line_index,
              fe_status_slot_i, fe_status_i.masked_taps, fe_status_i.trk_fault,
              fe_status_i.cascade_late);
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule

bind lbf_top lbf_sum_monitor u_sum_monitor (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .tb_i             (tb),
    .desc_i           (desc),
    .bf_valid_i       (bf_valid),
    .bf_tag_i         (bf_tag),
    .bf_sum_i         (bf_sum),
    .fe_status_valid_i(fe_status_valid),
    .fe_status_slot_i (fe_status_slot),
    .fe_status_i      (fe_status)
);
