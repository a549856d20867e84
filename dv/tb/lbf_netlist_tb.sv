// Script-driven testbench of a netlist of the block (lbf_top_netlist) in Icarus.
`timescale 1ns / 1ps
module lbf_netlist_tb #(
    parameter int NUM_CHANNELS = 8
);

`ifdef LBF_KNOWN_CHECKS
  import lbf_known_report::*;
`endif

  localparam int ADC_W = 12;
  localparam int ROW_W = NUM_CHANNELS * ADC_W;
  localparam int LINE_INDEX_W = 8;
  localparam int AXIS_W = 64;
  localparam int APB_ADDR_W = 18;
  localparam logic [APB_ADDR_W-1:0] SHADOW_BASE = 18'h1_0000;
  localparam int RESET_CYCLES = 8;
  localparam int HALF_PERIOD = 8;  // ns
  localparam logic [ADC_W-1:0] ADC_IDLE = 12'h800;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles;
  longint release_cycle = 0;

  always #HALF_PERIOD clk = ~clk;

  // At a rising edge, cycle is the number of the cycle that ends there.
  always @(negedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic post_en = 1'b0;
  logic adc_valid = 1'b0;
  logic [ROW_W-1:0] adc_data;
  logic tx_fire = 1'b0;
  logic [LINE_INDEX_W-1:0] tx_line = '0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic [AXIS_W-1:0] tdata;
  logic tvalid;
  logic tready = 1'b0;
  logic tlast;
  logic tuser;
  logic cas_valid;
  logic cas_first;
  logic [11:0] cas_tag;
  logic [95:0] cas_sum;
  logic irq;

  lbf_top_netlist u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_valid_i    (adc_valid),
      .adc_data_i     (adc_data),
      .tx_fire_i      (tx_fire),
      .tx_line_i      (tx_line),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'd0),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .cas_valid_i    (1'b0),
      .cas_first_i    (1'b0),
      .cas_tag_i      (12'd0),
      .cas_sum_i      (96'd0),
      .cas_valid_o    (cas_valid),
      .cas_first_o    (cas_first),
      .cas_tag_o      (cas_tag),
      .cas_sum_o      (cas_sum),
      .irq_o          (irq),
      .post_en_i      (post_en)
  );

  // EVENT LOG
  int log_file;
  int fire_file;
  int packet_file;
  int errors = 0;
  logic irq_q = 1'b0;

  // TIME BASE
  // As in the RTL testbench, phase_q and period_q describe the current cycle, and the strobe
  // is high in every second cycle from time 0.
  logic phase_q = 1'b1;
  longint period_q = -1;
  logic strobe_next;
  longint period_next;
  longint origin = 0;  // period of the first line of the adc file
  longint dut_base = 0;  // period 0 of the block after reset
  logic dut_base_valid = 1'b0;
  logic adc_announce = 1'b0;

  assign strobe_next = phase_q;
  assign period_next = period_q + 1;

  function automatic void note(input string text);
    $fdisplay(log_file, "%0d %0d: %s", cycle, period_q - origin, text);
  endfunction

  function automatic void fail(input string text);
    errors++;
    note({"ERROR ", text});
    $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // LANE DATA
  // The netlist flattens the unpacked port adc_data_i with channel 0 in its top bits.
  logic [ROW_W-1:0] adc_rows[$];
  logic [ROW_W-1:0] row_q = {NUM_CHANNELS{ADC_IDLE}};

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_lane
    assign adc_data[(NUM_CHANNELS-1-c)*ADC_W+:ADC_W] = row_q[c*ADC_W+:ADC_W];
  end

  always @(posedge clk) begin
    longint index;
    index = period_next - origin;
    phase_q <= ~phase_q;
    adc_valid <= strobe_next;
    if (strobe_next) begin
      period_q <= period_next;
      if (adc_announce && index >= 0 && dut_base_valid) begin
        $fdisplay(fire_file, "# adc %0d", origin - dut_base);
        adc_announce = 1'b0;
      end
      if (index >= 0 && index < adc_rows.size()) row_q <= adc_rows[index];
      else row_q <= {NUM_CHANNELS{ADC_IDLE}};
      // The first strobe the block sees only locks its phase, and period 0 follows.
      if (!dut_base_valid && rst_n && cycle + 1 >= release_cycle + 2) begin
        dut_base <= period_next + 1;
        dut_base_valid <= 1'b1;
        note($sformatf("first strobe after reset in release cycle + %0d", cycle + 1 - release_cycle));
      end
    end
  end

  // TRANSMIT SEQUENCER
  // Fires scheduled by cycle or by period, one at most per cycle, the cycle first.
  longint fire_time[$];
  bit fire_by_cycle[$];
  logic [LINE_INDEX_W-1:0] fire_line[$];
  int fires = 0;

  task automatic schedule(input bit by_cycle, input longint when,
                          input logic [LINE_INDEX_W-1:0] line);
    for (int i = 0; i < fire_time.size(); i++) begin
      if (fire_by_cycle[i] == by_cycle && fire_time[i] == when) begin
        fire_line[i] = line;
        return;
      end
    end
    fire_time.push_back(when);
    fire_by_cycle.push_back(by_cycle);
    fire_line.push_back(line);
  endtask

  always @(posedge clk) begin
    int hit;
    hit = -1;
    for (int i = 0; i < fire_time.size(); i++)
      if (fire_by_cycle[i] && fire_time[i] == cycle + 1) hit = i;
    if (hit < 0 && strobe_next)
      for (int i = 0; i < fire_time.size(); i++)
        if (!fire_by_cycle[i] && fire_time[i] == period_next) hit = i;
    tx_fire <= hit >= 0;
    if (hit >= 0) begin
      tx_line <= fire_line[hit];
      fire_time.delete(hit);
      fire_by_cycle.delete(hit);
      fire_line.delete(hit);
      fires++;
    end
  end

  // RESET WINDOW AND WATCHDOG
  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      $fflush;
      $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
    end
    if (rst_n && tx_fire) begin
      note($sformatf("fire line %0d", tx_line));
      if (cycle >= release_cycle + 2) $fdisplay(fire_file, "%0d %0d", period_q - dut_base, tx_line);
    end
    if (rst_n && irq !== irq_q) note($sformatf("irq %b", irq));
    irq_q <= irq;
    if ((!rst_n || cycle < release_cycle + 2) && cycle > 1) begin
      if (pready === 1'b1) fail("pready_o high in reset or right after it");
      if (tvalid === 1'b1) fail("m_axis_tvalid_o high in reset or right after it");
      if (cas_valid === 1'b1) fail("cas_valid_o high in reset or right after it");
      if (irq === 1'b1) fail("irq_o high in reset or right after it");
    end
  end

  // OUTPUTS FROM X
  // Every control output must be known in every cycle after reset. The data outputs may be
  // undefined while their valid is low, so they are only reported.
  localparam int NUM_CONTROL = 8;
  logic [NUM_CONTROL-1:0] control;
  logic [NUM_CONTROL-1:0] control_bad = '0;
  logic [3:0] data_bad = '0;
  string control_names[NUM_CONTROL] = '{
      "pready_o",
      "pslverr_o",
      "m_axis_tvalid_o",
      "m_axis_tlast_o",
      "m_axis_tuser_o",
      "irq_o",
      "cas_valid_o",
      "cas_first_o"
  };

  assign control = {cas_first, cas_valid, irq, tuser, tlast, tvalid, pslverr, pready};

  always @(negedge clk)
    if (rst_n) begin
      for (int i = 0; i < NUM_CONTROL; i++) begin
        if ($isunknown(control[i]) && !control_bad[i]) begin
          control_bad[i] = 1'b1;
          fail({control_names[i], " unknown after reset"});
        end
      end
      data_bad |= {$isunknown(cas_sum), $isunknown(cas_tag), $isunknown(tdata), $isunknown(prdata)};
    end

  // AXI4-STREAM SINK
  // Ready is drawn from the xorshift32 sequence of the RTL testbench's sink.
  int unsigned sink_percent = 100;
  int unsigned sink_state = 32'h1234_5678;
  longint sink_beats = 0;
  longint sink_packets = 0;
  logic held = 1'b0;
  logic [AXIS_W-1:0] held_data;
  logic held_last;
  logic held_user;

  function automatic int unsigned next_random();
    sink_state = sink_state ^ (sink_state << 13);
    sink_state = sink_state ^ (sink_state >> 17);
    sink_state = sink_state ^ (sink_state << 5);
    return sink_state;
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (held && (tvalid !== 1'b1 || tdata !== held_data || tlast !== held_last ||
                   tuser !== held_user))
        fail("axis sink: beat withdrawn or changed while stalled");
      if ($isunknown(tvalid)) fail("axis sink: tvalid unknown");
      if (tvalid === 1'b1 && tready) begin
        if ($isunknown({tdata, tlast, tuser})) fail($sformatf("axis sink: unknown beat %h", tdata));
        $fdisplay(packet_file, "%016h %0d %0d", tdata, tlast, tuser);
        sink_beats++;
        if (tlast) sink_packets++;
      end
      held = (tvalid === 1'b1) && !tready;
      held_data = tdata;
      held_last = tlast;
      held_user = tuser;
    end else begin
      held = 1'b0;
    end
    tready <= (sink_percent >= 100) ? 1'b1 : ((next_random() % 100) < sink_percent);
  end

  // APB MASTER
  // Outputs change at the falling edge, and a setup phase follows the access phase of the
  // previous transfer directly, as in the RTL testbench's master.
  bit busy = 1'b0;
  int unsigned transfers = 0;
  time last_end = 0;

  always @(negedge clk)
    if (!busy) begin
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      pstrb = 4'h0;
    end

  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [31:0] wdata, input logic [3:0] strobe,
                          output logic [31:0] rdata, output logic error);
    if (transfers == 0 || $time != last_end) @(posedge clk);
    busy = 1'b1;
    @(negedge clk);
    paddr = addr;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    pwdata = write ? wdata : 32'h0;
    pstrb = write ? strobe : 4'h0;

    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
    end
    rdata = prdata;
    error = pslverr;
    busy = 1'b0;
    transfers++;
    last_end = $time;
  endtask

  // FILES
  task automatic load_bank(input string file_name);
    int file;
    int words;
    logic [31:0] offset;
    logic [31:0] value;
    logic [31:0] unused;
    logic error;
    string line;

    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open bank file %s", file_name);
    words = 0;
    while ($fgets(line, file) > 0) begin
      if ($sscanf(line, "%h %h", offset, value) != 2) continue;
      transfer(1'b1, SHADOW_BASE + APB_ADDR_W'(4 * offset), value, 4'hF, unused, error);
      if (error) fail($sformatf("bank word %h refused with PSLVERR", offset));
      words++;
    end
    $fclose(file);
    note($sformatf("bank %s loaded, %0d words", file_name, words));
  endtask

  task automatic load_adc(input string file_name);
    int file;
    string line;
    string code;
    logic [ROW_W-1:0] row;

    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open adc file %s", file_name);
    adc_rows.delete();
    while ($fgets(line, file) > 0) begin
      if (line.len() < 3 * NUM_CHANNELS) continue;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        code = line.substr(3 * c, 3 * c + 2);
        row[c*ADC_W+:ADC_W] = code.atohex();
      end
      adc_rows.push_back(row);
    end
    $fclose(file);
    origin = period_q + 2;
    adc_announce = 1'b1;
    note($sformatf("adc %s, %0d periods from period %0d", file_name, adc_rows.size(), origin));
  endtask

  // SCRIPT
  // The commands have the RTL testbench's meaning. Any other command stops the run, because
  // this testbench has no model for it.
  task automatic run_script(input string file_name);
    int file;
    int count;
    string line;
    string command;
    string text;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    longint number;
    longint number2;
    logic [31:0] data;
    logic error;
    bit done;

    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open script %s", file_name);
    done = 1'b0;
    while (!done && $fgets(line, file) > 0) begin
      command = "";
      count = $sscanf(line, "%s", command);
      if (count < 1 || command.len() == 0 || command.substr(0, 0) == "#") continue;
      note(line.substr(0, line.len() - 2));

      if (command == "apb_write") begin
        c = 32'hF;
        count = $sscanf(line, "%s %h %h %h", command, a, b, c);
        transfer(1'b1, a[APB_ADDR_W-1:0], b, c[3:0], data, error);
        if (error) fail($sformatf("write %h: unexpected PSLVERR", a));
      end else if (command == "apb_read" || command == "poll") begin
        c = 32'hFFFF_FFFF;
        count = $sscanf(line, "%s %h %h %h", command, a, b, c);
        forever begin
          transfer(1'b0, a[APB_ADDR_W-1:0], 32'h0, 4'h0, data, error);
          if (error) begin
            fail($sformatf("read %h: unexpected PSLVERR", a));
            break;
          end
          if ((data & c) == (b & c)) break;
          if (command == "apb_read") begin
            fail($sformatf("read %h: got %h, expected %h mask %h", a, data, b, c));
            break;
          end
        end
      end else if (command == "load_bank") begin
        count = $sscanf(line, "%s %s", command, text);
        load_bank(text);
      end else if (command == "adc") begin
        count = $sscanf(line, "%s %s", command, text);
        load_adc(text);
      end else if (command == "fire") begin
        count = $sscanf(line, "%s %d %d", command, number, number2);
        if (origin + number <= period_q) fail($sformatf("fire at period %0d is in the past", number));
        schedule(1'b0, origin + number, number2[LINE_INDEX_W-1:0]);
      end else if (command == "fire_after") begin
        count = $sscanf(line, "%s %d %d", command, number, number2);
        if (number < 1) $fatal(1, "fire_after needs at least one cycle");
        schedule(1'b1, cycle + 1 + number, number2[LINE_INDEX_W-1:0]);
      end else if (command == "sink") begin
        count = $sscanf(line, "%s %d %d", command, number, number2);
        sink_percent = number;
        sink_state = (number2 == 0) ? 32'h1234_5678 : number2;
      end else if (command == "wait") begin
        count = $sscanf(line, "%s %d", command, number);
        repeat (2 * number) @(posedge clk);
      end else if (command == "wait_until") begin
        count = $sscanf(line, "%s %d", command, number);
        while (!(strobe_next && period_next >= origin + number)) @(posedge clk);
        @(posedge clk);
      end else if (command == "wait_cycles") begin
        count = $sscanf(line, "%s %d", command, number);
        repeat (number) @(posedge clk);
      end else if (command == "wait_irq") begin
        while (irq !== 1'b1) @(posedge clk);
      end else if (command == "wait_packets") begin
        count = $sscanf(line, "%s %d", command, number);
        while (sink_packets < number) @(posedge clk);
      end else if (command == "end") begin
        done = 1'b1;
      end else begin
        $fflush;
        $fatal(1, "script command '%s' is not modelled in the netlist testbench", command);
      end
    end
    $fclose(file);
  endtask

`ifdef LBF_KNOWN_CHECKS
  // KNOWN-VALUE CHECKS
  // Each failed checker of the netlist with its failed edges and the cycle of its first one.
  task automatic report_known_checks();
    $display("known-value checks: %0d instances, %0d failed, %0d failed edges", checks,
             failed_names.size(), failures);
    foreach (failed_names[i])
      $display("known-value check failed: %s, %0d edges from cycle %0d", failed_names[i],
               failed_edges[i], (failed_first[i] - HALF_PERIOD) / (2 * HALF_PERIOD));
    if (checks == 0) fail("the model holds no known-value checker");
    if (failed_names.size() != 0) fail($sformatf("%0d known-value checks failed", failed_names.size()));
  endtask
`endif

  // MAIN
  initial begin
    string script;

    log_file = $fopen("tb.log", "w");
    fire_file = $fopen("fires.txt", "w");
    packet_file = $fopen("packets.txt", "w");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    if (!$value$plusargs("post_en=%b", post_en)) post_en = 1'b0;
    if (!$value$plusargs("script=%s", script)) $fatal(1, "no +script=FILE");

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;

    run_script(script);

    $display("sink: %0d packets, %0d beats", sink_packets, sink_beats);
    $display("fires issued: %0d, cycles: %0d", fires, cycle);
    $display("control outputs unknown after reset: %0d", $countones(control_bad));
    $display(
        "data outputs unknown in some cycle: prdata_o %0d, m_axis_tdata_o %0d, cas_tag_o %0d, cas_sum_o %0d",
        data_bad[0], data_bad[1], data_bad[2], data_bad[3]);
`ifdef LBF_KNOWN_CHECKS
    report_known_checks();
`endif
    $fclose(log_file);
    $fclose(fire_file);
    $fclose(packet_file);
    if (errors != 0) $fatal(1, "%0d check(s) failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
