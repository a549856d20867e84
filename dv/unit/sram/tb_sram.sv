// Unit testbench of the RAM wrappers at every shape of the design and on every macro they use.
module tb_sram;

  timeunit 1ns; timeprecision 100ps;

  // SHAPES
  localparam int unsigned NUM_1P = 10;
  localparam int unsigned NUM_2P = 15;
  localparam int unsigned DEPTH_1P[NUM_1P] = '{1024, 1024, 1024, 256, 64, 256, 256, 256, 1024, 512};
  localparam int unsigned WIDTH_1P[NUM_1P] = '{128, 64, 32, 48, 146, 70, 80, 90, 8, 77};
  localparam int unsigned DEPTH_2P[NUM_2P] = '{128, 34, 64, 256, 256, 128, 32, 64, 128, 256, 64, 64, 64, 16, 16};
  localparam int unsigned WIDTH_2P[NUM_2P] = '{128, 113, 112, 96, 48, 96, 129, 133, 137, 66, 100, 104, 108, 100, 112};

  logic clk = 1'b0;
  logic done_1p[NUM_1P];
  logic done_2p[NUM_2P];
  int errors_1p[NUM_1P];
  int errors_2p[NUM_2P];

  always #7.8 clk = ~clk;

  for (genvar i = 0; i < NUM_1P; i++) begin : gen_1p
    tb_sram_port_1p #(
        .DEPTH(DEPTH_1P[i]),
        .WIDTH(WIDTH_1P[i])
    ) u_port (
        .clk_i   (clk),
        .done_o  (done_1p[i]),
        .errors_o(errors_1p[i])
    );
  end

  for (genvar i = 0; i < NUM_2P; i++) begin : gen_2p
    tb_sram_port_2p #(
        .DEPTH(DEPTH_2P[i]),
        .WIDTH(WIDTH_2P[i])
    ) u_port (
        .clk_i   (clk),
        .done_o  (done_2p[i]),
        .errors_o(errors_2p[i])
    );
  end

  // CHECK
  initial begin
    int errors;
    bit all_done;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int i = 0; i < NUM_1P; i++) all_done &= done_1p[i];
      for (int i = 0; i < NUM_2P; i++) all_done &= done_2p[i];
      if (all_done) break;
    end
    if (!all_done) $fatal(1, "watchdog: the ports did not finish");
    errors = 0;
    for (int i = 0; i < NUM_1P; i++) errors += errors_1p[i];
    for (int i = 0; i < NUM_2P; i++) errors += errors_2p[i];
    if (errors != 0) $fatal(1, "%0d read mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
