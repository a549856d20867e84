// Unit testbench of the spectral filter with a coefficient memory model behind the read port.
module tb_lbf_specfilt;
  import lbf_pkg::*;

  localparam int LATENCY = 7;
  localparam int MAX_CYCLES = 16384;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  lbf_desc_t desc[NUM_SLOTS];
  logic in_valid, out_valid;
  lbf_blk_tag_t in_tag, out_tag;
  lbf_cplx_pair_t in_data, out_data;
  logic coef_req_valid, coef_req_bank;
  logic [BIN_W-1:0] coef_req_bin;
  lbf_coef_set_t coef;

  lbf_specfilt u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .desc_i          (desc),
      .in_valid_i      (in_valid),
      .in_tag_i        (in_tag),
      .in_data_i       (in_data),
      .coef_req_valid_o(coef_req_valid),
      .coef_req_bank_o (coef_req_bank),
      .coef_req_bin_o  (coef_req_bin),
      .coef_i          (coef),
      .out_valid_o     (out_valid),
      .out_tag_o       (out_tag),
      .out_data_o      (out_data)
  );

  // COEFFICIENT MEMORY MODEL
  // Two register stages give the data exactly COEF_LAT cycles after the request.
  lbf_coef_t bank_image[NUM_BANKS][MAX_PARTITIONS][FFT_LEN];
  logic req_valid_q;
  logic req_bank_q;
  logic [BIN_W-1:0] req_bin_q;
  int requests = 0;

  always @(posedge clk) begin
    req_valid_q <= coef_req_valid;
    req_bank_q  <= coef_req_bank;
    req_bin_q   <= coef_req_bin;
    if (rst_n && coef_req_valid) requests++;
    if (req_valid_q) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int p = 0; p < MAX_PARTITIONS; p++) begin
          coef[lane][p] <= bank_image[req_bank_q][p][lane*BLOCK_LEN+int'(req_bin_q)];
        end
      end
    end
  end

  // CHECKER
  int expected[MAX_CYCLES][11];
  int num_expected = 0;
  int position = 0;
  int errors = 0;
  longint start_cycles[$];

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // Expected values are in input order, so after a reset the checker skips to the first
  // block that had not started.
  int blocks_in = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      position = blocks_in * BLOCK_LEN;
      start_cycles.delete();
    end else begin
      if (in_valid && in_tag.sop) begin
        start_cycles.push_back(cycle);
        blocks_in++;
      end
      if (out_valid) begin
        int got[11];
        got = '{
            int'(out_tag.slot),
            int'(out_tag.block),
            int'(out_tag.stream),
            int'(out_tag.first_block),
            int'(out_tag.last_block),
            int'(out_tag.sop),
            int'(out_tag.eop),
            int'(out_data[0].re),
            int'(out_data[0].im),
            int'(out_data[1].re),
            int'(out_data[1].im)
        };
        if (out_tag.sop) begin
          if (start_cycles.size() == 0) error("output block without input");
          else if (cycle - start_cycles.pop_front() != LATENCY) error("latency");
        end
        if (position >= num_expected) begin
          error("more output than expected");
        end else if (got != expected[position]) begin
          error($sformatf("output %0d: got %p expected %p", position, got, expected[position]));
        end
        position++;
      end
    end
  end

  // STIMULUS
  initial begin
    int file, count, fields[13], slot, partitions_m1, bank, p, k, re, im;

    file = $fopen("desc.txt", "r");
    if (file == 0) $fatal(1, "missing desc.txt");
    for (int i = 0; i < NUM_SLOTS; i++) begin
      desc[i] = '0;
    end
    while ($fscanf(
        file, "%d %d %d\n", slot, partitions_m1, bank
    ) == 3) begin
      desc[slot].entry.partitions_m1 = 2'(partitions_m1);
      desc[slot].bank = lbf_bank_e'(bank);
    end
    $fclose(file);

    file = $fopen("coef.txt", "r");
    if (file == 0) $fatal(1, "missing coef.txt");
    while ($fscanf(
        file, "%d %d %d %d %d\n", bank, p, k, re, im
    ) == 5) begin
      bank_image[bank][p][k].re = 16'(re);
      bank_image[bank][p][k].im = 16'(im);
    end
    $fclose(file);

    file = $fopen("filt_exp.txt", "r");
    if (file == 0) $fatal(1, "missing filt_exp.txt");
    while (num_expected < MAX_CYCLES) begin
      count = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          expected[num_expected][0],
          expected[num_expected][1],
          expected[num_expected][2],
          expected[num_expected][3],
          expected[num_expected][4],
          expected[num_expected][5],
          expected[num_expected][6],
          expected[num_expected][7],
          expected[num_expected][8],
          expected[num_expected][9],
          expected[num_expected][10]
      );
      if (count != 11) break;
      num_expected++;
    end
    if (!$feof(file)) $fatal(1, "expected values do not fit the buffer");
    $fclose(file);

    in_valid = 1'b0;
    in_tag   = '0;
    in_data  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    file = $fopen("filt_in.txt", "r");
    if (file == 0) $fatal(1, "missing filt_in.txt");
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6],
        fields[7],
        fields[8],
        fields[9],
        fields[10],
        fields[11],
        fields[12]
    ) == 13) begin
      rst_n = fields[0] == 0;
      in_valid = rst_n && fields[1][0];
      in_tag = '0;
      in_tag.sop = fields[2][0];
      in_tag.eop = fields[3][0];
      in_tag.slot = fields[4][SLOT_W-1:0];
      in_tag.block = fields[5][BLOCK_INDEX_W-1:0];
      in_tag.stream = fields[6][0];
      in_tag.first_block = fields[7][0];
      in_tag.last_block = fields[8][0];
      in_data[0].re = fields[9][CPLX_W-1:0];
      in_data[0].im = fields[10][CPLX_W-1:0];
      in_data[1].re = fields[11][CPLX_W-1:0];
      in_data[1].im = fields[12][CPLX_W-1:0];
      @(negedge clk);
    end
    $fclose(file);
    in_valid = 1'b0;
    repeat (20) @(negedge clk);

    if (position != num_expected) error($sformatf("%0d of %0d outputs", position, num_expected));
    $display("%0d outputs checked, %0d coefficient requests, %0d errors", position, requests,
             errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
