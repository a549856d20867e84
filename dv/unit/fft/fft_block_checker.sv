// Compares one block stream with the expected blocks, checks latency and tags, dumps it.
module fft_block_checker
  import lbf_pkg::*;
#(
    parameter string NAME = "fwd",
    parameter int LATENCY = 142,
    parameter int MAX_BLOCKS = 64
) (
    input logic clk_i,
    input logic rst_ni,
    input longint cycle_i,
    input logic ref_valid_i,
    input lbf_blk_tag_t ref_tag_i,
    input logic out_valid_i,
    input lbf_blk_tag_t out_tag_i,
    input lbf_cplx_pair_t out_data_i
);

  int expected[MAX_BLOCKS*BLOCK_LEN][4];
  bit started[MAX_BLOCKS];
  bit done[MAX_BLOCKS];
  bit lost[MAX_BLOCKS];
  longint start_cycle[MAX_BLOCKS];
  lbf_blk_tag_t start_tag[MAX_BLOCKS];
  int errors = 0;
  int blocks_done = 0;
  int current = -1;
  int position = 0;
  int dump;

  // EXPECTED VALUES
  initial begin
    int file, count, line;
    file = $fopen({NAME, "_exp.txt"}, "r");
    if (file == 0) $fatal(1, "%s: cannot open %s_exp.txt", NAME, NAME);
    line = 0;
    while (line < MAX_BLOCKS * BLOCK_LEN) begin
      count = $fscanf(
          file,
          "%d %d %d %d\n",
          expected[line][0],
          expected[line][1],
          expected[line][2],
          expected[line][3]
      );
      if (count != 4) break;
      line++;
    end
    if (!$feof(file)) $fatal(1, "expected values do not fit the buffer");
    $fclose(file);
    dump = $fopen({NAME, "_out.txt"}, "w");
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("ERROR %s at cycle %0d: %s", NAME, cycle_i, text);
  endfunction

  // MONITOR
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int id = 0; id < MAX_BLOCKS; id++) begin
        if (started[id] && !done[id]) lost[id] = 1'b1;
      end
      current = -1;
    end else begin
      if (ref_valid_i && ref_tag_i.sop) begin
        started[ref_tag_i.block] = 1'b1;
        start_cycle[ref_tag_i.block] = cycle_i;
        start_tag[ref_tag_i.block] = ref_tag_i;
      end
      if (out_valid_i) begin
        if (out_tag_i.sop) begin
          current  = int'(out_tag_i.block);
          position = 0;
          if (!started[current]) error($sformatf("block %0d never entered", current));
          else if (cycle_i - start_cycle[current] != LATENCY)
            error($sformatf("block %0d latency %0d", current, cycle_i - start_cycle[current]));
          if (out_tag_i.slot != start_tag[current].slot || out_tag_i.stream !=
              start_tag[current].stream || out_tag_i.first_block != start_tag[current].first_block
              || out_tag_i.last_block != start_tag[current].last_block)
            error($sformatf("block %0d tag fields", current));
        end
        if (current < 0) begin
          error("output outside a block");
        end else begin
          int line;
          line = current * BLOCK_LEN + position;
          if (out_tag_i.block != 7'(current)) error("block field changed inside a block");
          if (out_tag_i.eop != (position == BLOCK_LEN - 1)) error("eop misplaced");
          if (out_tag_i.sop != (position == 0)) error("sop misplaced");
          if (int'(out_data_i[0].re) != expected[line][0] ||
              int'(out_data_i[0].im) != expected[line][1] ||
              int'(out_data_i[1].re) != expected[line][2] ||
              int'(out_data_i[1].im) != expected[line][3])
            error($sformatf(
                  "block %0d cycle %0d got %0d %0d %0d %0d expected %0d %0d %0d %0d",
                  current,
                  position,
                  int'(out_data_i[0].re),
                  int'(out_data_i[0].im),
                  int'(out_data_i[1].re),
                  int'(out_data_i[1].im),
                  expected[line][0],
                  expected[line][1],
                  expected[line][2],
                  expected[line][3]
                  ));
          $fdisplay(dump, "%0d %0d %0d %0d %0d %0d", current, position, int'(out_data_i[0].re),
                    int'(out_data_i[0].im), int'(out_data_i[1].re), int'(out_data_i[1].im));
          position++;
          if (position == BLOCK_LEN) begin
            done[current] = 1'b1;
            blocks_done++;
            current = -1;
          end
        end
      end
    end
  end

  // SUMMARY
  function automatic int finish(int num_blocks);
    int missing = 0;
    int dropped = 0;
    for (int id = 0; id < num_blocks; id++) begin
      if (lost[id] || !started[id]) dropped++;
      else if (!done[id]) missing++;
    end
    if (missing != 0) error($sformatf("%0d blocks never left", missing));
    if (dropped > 3) error($sformatf("%0d blocks lost to the reset", dropped));
    $fclose(dump);
    $display("%s: %0d blocks checked, %0d lost to the reset, %0d errors", NAME, blocks_done,
             dropped, errors);
    return errors;
  endfunction

endmodule
