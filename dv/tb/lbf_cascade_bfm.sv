// Cascade partner: idle unless a line of partial sums is sent.
module lbf_cascade_bfm
  import lbf_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                strobe_next_i,
    output logic                                cas_valid_o,
    output logic                                cas_first_o,
    output logic [CAS_TAG_W-1:0]                cas_tag_o,
    output logic [NUM_BEAMS-1:0][SUM_W-1:0]     cas_sum_o,
    input  logic                                cas_valid_i,
    input  logic                                cas_first_i,
    input  logic [CAS_TAG_W-1:0]                cas_tag_i,
    input  logic [NUM_BEAMS-1:0][SUM_W-1:0]     cas_sum_i
);

  int unsigned lines_seen;  // first samples on our cascade output

  initial begin
    cas_valid_o = 1'b0;
    cas_first_o = 1'b0;
    cas_tag_o = '0;
    cas_sum_o = '0;
    lines_seen = 0;
  end

  // Sends one partner line, one sample per period in the strobe cycle, with a
  // constant partial sum on every beam.
  task automatic send_line(input logic [CAS_TAG_W-1:0] tag, input int unsigned samples,
                           input logic signed [SUM_W-1:0] value);
    for (int unsigned n = 0; n < samples; n++) begin
      do @(posedge clk_i); while (!strobe_next_i);
      cas_valid_o <= 1'b1;
      cas_first_o <= (n == 0);
      cas_tag_o   <= tag;
      for (int b = 0; b < NUM_BEAMS; b++) cas_sum_o[b] <= value;
      @(posedge clk_i);
      cas_valid_o <= 1'b0;
      cas_first_o <= 1'b0;
    end
  endtask

  always @(posedge clk_i) if (cas_valid_i === 1'b1 && cas_first_i === 1'b1) lines_seen++;

endmodule
