// Pulse compression chain testbench: forward FFT, spectral filter, pair reorder, inverse FFT.
module tb_lbf_pulse_chain;
  import lbf_pkg::*;

  localparam int LATENCY = 142 + 7 + 120 + 142;
  localparam int MAX_CYCLES = 32768;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // CHAIN
  lbf_desc_t desc[NUM_SLOTS];
  logic in_valid, spec_valid, filt_valid, nat_valid, out_valid;
  lbf_blk_tag_t in_tag, spec_tag, filt_tag, nat_tag, out_tag;
  lbf_cplx_pair_t in_data, spec_data, filt_data, nat_data, out_data;
  logic coef_req_valid, coef_req_bank;
  logic [BIN_W-1:0] coef_req_bin;
  lbf_coef_set_t coef;

  lbf_fft #(
      .INVERSE(1'b0)
  ) u_fwd (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_tag_i   (in_tag),
      .in_data_i  (in_data),
      .out_valid_o(spec_valid),
      .out_tag_o  (spec_tag),
      .out_data_o (spec_data)
  );

  lbf_specfilt u_filt (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .desc_i          (desc),
      .in_valid_i      (spec_valid),
      .in_tag_i        (spec_tag),
      .in_data_i       (spec_data),
      .coef_req_valid_o(coef_req_valid),
      .coef_req_bank_o (coef_req_bank),
      .coef_req_bin_o  (coef_req_bin),
      .coef_i          (coef),
      .out_valid_o     (filt_valid),
      .out_tag_o       (filt_tag),
      .out_data_o      (filt_data)
  );

  lbf_pair_reorder u_reorder (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (filt_valid),
      .in_tag_i   (filt_tag),
      .in_data_i  (filt_data),
      .out_valid_o(nat_valid),
      .out_tag_o  (nat_tag),
      .out_data_o (nat_data)
  );

  lbf_fft #(
      .INVERSE(1'b1)
  ) u_inv (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (nat_valid),
      .in_tag_i   (nat_tag),
      .in_data_i  (nat_data),
      .out_valid_o(out_valid),
      .out_tag_o  (out_tag),
      .out_data_o (out_data)
  );

  // COEFFICIENT MEMORY MODEL
  lbf_coef_t bank_image[NUM_BANKS][MAX_PARTITIONS][FFT_LEN];
  logic req_valid_q;
  logic req_bank_q;
  logic [BIN_W-1:0] req_bin_q;

  always @(posedge clk) begin
    req_valid_q <= coef_req_valid;
    req_bank_q  <= coef_req_bank;
    req_bin_q   <= coef_req_bin;
    if (req_valid_q) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int p = 0; p < MAX_PARTITIONS; p++) begin
          coef[lane][p] <= bank_image[req_bank_q][p][lane*BLOCK_LEN+int'(req_bin_q)];
        end
      end
    end
  end

  // CHECKER AND DUMP
  int expected[MAX_CYCLES][4];
  int num_expected = 0;
  int position = 0;
  int cycle_in_block = 0;
  int errors = 0;
  int dump;
  longint start_cycles[$];

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (in_valid && in_tag.sop) start_cycles.push_back(cycle);
      if (out_valid) begin
        int got[4];
        got = '{
            int'(out_data[0].re),
            int'(out_data[0].im),
            int'(out_data[1].re),
            int'(out_data[1].im)
        };
        if (out_tag.sop) begin
          cycle_in_block = 0;
          if (start_cycles.size() == 0) error("output block without input");
          else if (cycle - start_cycles.pop_front() != LATENCY) error("latency");
        end
        if (position >= num_expected) error("more output than expected");
        else if (got != expected[position])
          error($sformatf("output %0d: got %p expected %p", position, got, expected[position]));
        $fdisplay(dump, "%0d %0d %0d %0d %0d %0d %0d", out_tag.slot, out_tag.block, out_tag.stream,
                  cycle_in_block, got[1], got[2], got[3]);
        position++;
        cycle_in_block++;
      end
    end
  end

  // STIMULUS
  initial begin
    int file, count, fields[12], slot, partitions_m1, bank, p, k, re, im;

    for (int i = 0; i < NUM_SLOTS; i++) begin
      desc[i] = '0;
    end
    file = $fopen("desc.txt", "r");
    if (file == 0) $fatal(1, "missing desc.txt");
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

    file = $fopen("chain_exp.txt", "r");
    if (file == 0) $fatal(1, "missing chain_exp.txt");
    while (num_expected < MAX_CYCLES) begin
      count = $fscanf(
          file,
          "%d %d %d %d\n",
          expected[num_expected][0],
          expected[num_expected][1],
          expected[num_expected][2],
          expected[num_expected][3]
      );
      if (count != 4) break;
      num_expected++;
    end
    if (!$feof(file)) $fatal(1, "expected values do not fit the buffer");
    $fclose(file);
    dump = $fopen("chain_out.txt", "w");

    in_valid = 1'b0;
    in_tag = '0;
    in_data = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    file = $fopen("chain_in.txt", "r");
    if (file == 0) $fatal(1, "missing chain_in.txt");
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d\n",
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
        fields[11]
    ) == 12) begin
      in_valid = fields[0][0];
      in_tag = '0;
      in_tag.sop = fields[1][0];
      in_tag.eop = fields[2][0];
      in_tag.slot = fields[3][SLOT_W-1:0];
      in_tag.block = fields[4][BLOCK_INDEX_W-1:0];
      in_tag.stream = fields[5][0];
      in_tag.first_block = fields[6][0];
      in_tag.last_block = fields[7][0];
      in_data[0].re = fields[8][CPLX_W-1:0];
      in_data[0].im = fields[9][CPLX_W-1:0];
      in_data[1].re = fields[10][CPLX_W-1:0];
      in_data[1].im = fields[11][CPLX_W-1:0];
      @(negedge clk);
    end
    $fclose(file);
    $fclose(dump);

    if (position != num_expected) error($sformatf("%0d of %0d outputs", position, num_expected));
    $display("%0d outputs checked, %0d errors", position, errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
