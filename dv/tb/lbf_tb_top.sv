// Top-level testbench of lbf_top, driven by a command script.
module lbf_tb_top
  import lbf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 16,
    parameter int unsigned NUM_CHIPS = 1  // 2: a partner chip feeds our cascade inputs
);

  localparam int unsigned NUM_LANES = NUM_CHIPS * NUM_CHANNELS;
  localparam int unsigned ROW_W = NUM_LANES * ADC_W;
  localparam int unsigned OUR_LANE = (NUM_CHIPS - 1) * NUM_CHANNELS;  // lanes of the partner first
  localparam int unsigned SKEW_HISTORY = 512;  // cycles

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned max_cycles;
  longint unsigned release_cycle;
  bit in_reset;  // a scripted reset is asserted

  initial begin
    clk = 1'b0;
    forever #8 clk = ~clk;
  end

  // DUT PORTS
  logic adc_valid;
  logic [ADC_W-1:0] lane_data[NUM_LANES];
  logic [ADC_W-1:0] adc_data[NUM_CHANNELS];
  logic tx_fire;
  logic [LINE_INDEX_W-1:0] tx_line;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic our_psel;
  logic our_penable;
  logic our_pready;
  logic [31:0] our_prdata;
  logic our_pslverr;
  int unsigned apb_chip;  // chip the APB master talks to, ours is NUM_CHIPS - 1
  logic [AXIS_W-1:0] tdata;
  logic tvalid;
  logic tready;
  logic tlast;
  logic tuser;
  logic cas_valid_in;
  logic cas_first_in;
  logic [CAS_TAG_W-1:0] cas_tag_in;
  logic [NUM_BEAMS-1:0][SUM_W-1:0] cas_sum_in;
  logic cas_valid_out;
  logic cas_first_out;
  logic [CAS_TAG_W-1:0] cas_tag_out;
  logic [NUM_BEAMS-1:0][SUM_W-1:0] cas_sum_out;
  logic irq;
  logic post_en;

  // PARTNER CHIP PORTS
  logic partner_pready;
  logic [31:0] partner_prdata;
  logic partner_pslverr;
  logic partner_tvalid;
  int unsigned partner_errors;  // sink errors of the partner chip
  logic bfm_valid;  // the cascade model drives the first chip's inputs
  logic bfm_first;
  logic [CAS_TAG_W-1:0] bfm_tag;
  logic [NUM_BEAMS-1:0][SUM_W-1:0] bfm_sum;
  logic first_valid;  // cascade output of the first chip, seen by the cascade model
  logic first_first;
  logic [CAS_TAG_W-1:0] first_tag;
  logic [NUM_BEAMS-1:0][SUM_W-1:0] first_sum;
  int unsigned cas_skew;  // periods between the partner chip's output and our input

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_our_lane
    assign adc_data[c] = lane_data[OUR_LANE+c];
  end

  assign our_psel = psel && apb_chip == NUM_CHIPS - 1;
  assign our_penable = penable && apb_chip == NUM_CHIPS - 1;
  assign pready = (apb_chip == NUM_CHIPS - 1) ? our_pready : partner_pready;
  assign prdata = (apb_chip == NUM_CHIPS - 1) ? our_prdata : partner_prdata;
  assign pslverr = (apb_chip == NUM_CHIPS - 1) ? our_pslverr : partner_pslverr;

  lbf_top #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_valid_i    (adc_valid),
      .adc_data_i     (adc_data),
      .tx_fire_i      (tx_fire),
      .tx_line_i      (tx_line),
      .paddr_i        (paddr),
      .psel_i         (our_psel),
      .penable_i      (our_penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (our_pready),
      .prdata_o       (our_prdata),
      .pslverr_o      (our_pslverr),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .cas_valid_i    (cas_valid_in),
      .cas_first_i    (cas_first_in),
      .cas_tag_i      (cas_tag_in),
      .cas_sum_i      (cas_sum_in),
      .cas_valid_o    (cas_valid_out),
      .cas_first_o    (cas_first_out),
      .cas_tag_o      (cas_tag_out),
      .cas_sum_o      (cas_sum_out),
      .irq_o          (irq),
      .post_en_i      (post_en)
  );

  // EVENT LOG
  int log_file;
  int fire_file;
  int errors;
  logic irq_q;

  // TIME BASE
  // phase_q and period_q describe the current cycle. Period 0 is the first one after time 0.
  logic phase_q;
  longint period_q;
  logic strobe_next;
  longint period_next;
  longint origin;  // period of the first line of the adc file
  longint dut_base;  // period 0 of the block after the last reset
  logic dut_base_valid;
  logic adc_announce;  // write the adc origin to fires.txt when its first line goes out
  bit strobe_gap[longint];
  bit strobe_double[longint];
  bit strobe_on;  // the strobe runs, from time 0 unless +strobe_off

  assign strobe_next = phase_q;
  assign period_next = period_q + 1;

  // LANE DATA
  logic [ROW_W-1:0] adc_rows[$];
  logic [ROW_W-1:0] row_q;
  logic ramp_load;
  logic [ADC_W-1:0] ramp_start;
  logic ramp_en;
  logic ramp_request;
  longint ramp_period;  // first period of the ramp, or -1 for the next one
  longint ramp_error_period[NUM_LANES];
  longint ramp_skip_period[NUM_LANES];
  longint ramp_repeat_period[NUM_LANES];
  longint stuck_first[NUM_LANES];
  longint stuck_last[NUM_LANES];
  logic [ADC_W-1:0] stuck_mask[NUM_LANES];
  logic [ADC_W-1:0] stuck_value[NUM_LANES];

  function automatic logic [ROW_W-1:0] idle_row();
    logic [ROW_W-1:0] row;
    for (int c = 0; c < NUM_LANES; c++) row[c*ADC_W+:ADC_W] = 12'h800;
    return row;
  endfunction

  initial begin
    phase_q = 1'b1;
    period_q = -1;
    origin = 0;
    dut_base = 0;
    dut_base_valid = 1'b0;
    adc_announce = 1'b0;
    strobe_on = !$test$plusargs("strobe_off");
    adc_valid = 1'b0;
    row_q = idle_row();
    ramp_load = 1'b0;
    ramp_start = '0;
    ramp_en = 1'b0;
    ramp_request = 1'b0;
    ramp_period = -1;
    for (int c = 0; c < NUM_LANES; c++) begin
      ramp_error_period[c] = -1;
      ramp_skip_period[c] = -1;
      ramp_repeat_period[c] = -1;
      stuck_first[c] = -1;
      stuck_last[c] = -2;
      stuck_mask[c] = '0;
      stuck_value[c] = '0;
    end
  end

  always @(posedge clk) begin
    longint index;
    index = period_next - origin;
    phase_q <= ~phase_q;
    if (strobe_next) period_q <= period_next;
    adc_valid <= strobe_on && (strobe_next ? !strobe_gap.exists(period_next)
                                           : strobe_double.exists(period_q));
    if (strobe_next) begin
      if (adc_announce && index >= 0 && dut_base_valid) begin
        $fdisplay(fire_file, "# adc %0d", origin - dut_base);
        adc_announce = 1'b0;
      end
      if (index >= 0 && index < longint'(adc_rows.size())) row_q <= adc_rows[index];
      else row_q <= idle_row();
      // The first strobe the block sees only locks its phase, and period 0 follows.
      if (!dut_base_valid && strobe_on && rst_n && cycle + 1 >= release_cycle + 2) begin
        dut_base <= period_next + 1;
        dut_base_valid <= 1'b1;
        note($sformatf("first strobe after reset in release cycle + %0d", cycle + 1 - release_cycle));
      end
    end
  end

  for (genvar c = 0; c < NUM_LANES; c++) begin : g_lane
    lbf_adc_bfm #(
        .CHANNEL(c)
    ) u_adc (
        .clk_i       (clk),
        .strobe_i    (adc_valid),
        .code_i      (row_q[c*ADC_W+:ADC_W]),
        .ramp_load_i (ramp_load),
        .ramp_start_i(ramp_start),
        .ramp_en_i   (ramp_en),
        .ramp_error_i (period_q == ramp_error_period[c] && phase_q == 0),
        .ramp_skip_i  (period_q == ramp_skip_period[c] && phase_q == 0),
        .ramp_repeat_i(period_q == ramp_repeat_period[c] && phase_q == 0),
        .stuck_mask_i (period_q >= stuck_first[c] && period_q <= stuck_last[c] ? stuck_mask[c] : '0),
        .stuck_value_i(stuck_value[c]),
        .data_o       (lane_data[c])
    );
  end

  // The counters load in the phase-1 cycle before the first ramp strobe, so lane c sends
  // START + c in that strobe and ramp_en never shows a stale counter.
  always @(posedge clk) begin
    ramp_load <= 1'b0;
    if (ramp_request && !strobe_next && !ramp_load && (ramp_period < 0 || period_next == ramp_period))
      ramp_load <= 1'b1;
    if (ramp_load) begin
      ramp_en <= 1'b1;
      ramp_request <= 1'b0;
    end
  end

  // TRANSMIT, APB, OUTPUT AND CASCADE MODELS
  lbf_tx_bfm u_tx (
      .clk_i        (clk),
      .strobe_next_i(strobe_next),
      .period_next_i(period_next),
      .cycle_next_i (cycle + 1),
      .tx_fire_o    (tx_fire),
      .tx_line_o    (tx_line)
  );

  lbf_apb_master u_apb (
      .clk_i    (clk),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  lbf_axis_sink u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tdata_i (tdata),
      .tvalid_i(tvalid),
      .tready_o(tready),
      .tlast_i (tlast),
      .tuser_i (tuser)
  );

  lbf_cascade_bfm u_cascade (
      .clk_i        (clk),
      .strobe_next_i(strobe_next),
      .period_next_i(period_next),
      .base_i       (dut_base),
      .cas_valid_o  (bfm_valid),
      .cas_first_o  (bfm_first),
      .cas_tag_o    (bfm_tag),
      .cas_sum_o    (bfm_sum),
      .cas_valid_i  (first_valid),
      .cas_first_i  (first_first),
      .cas_tag_i    (first_tag),
      .cas_sum_i    (first_sum)
  );

  // PARTNER CHIP
  // The first chip takes lanes 0 to NUM_CHANNELS - 1 and the cascade model's sums. Its
  // cascade output reaches ours through a delay of cas_skew periods.
  if (NUM_CHIPS == 1) begin : g_single
    assign cas_valid_in = bfm_valid;
    assign cas_first_in = bfm_first;
    assign cas_tag_in = bfm_tag;
    assign cas_sum_in = bfm_sum;
    assign first_valid = cas_valid_out;
    assign first_first = cas_first_out;
    assign first_tag = cas_tag_out;
    assign first_sum = cas_sum_out;
    assign partner_pready = 1'b0;
    assign partner_prdata = '0;
    assign partner_pslverr = 1'b0;
    assign partner_tvalid = 1'b0;
    assign partner_errors = 0;
  end else begin : g_partner
    typedef struct packed {
      logic                            valid;
      logic                            first;
      logic [CAS_TAG_W-1:0]            tag;
      logic [NUM_BEAMS-1:0][SUM_W-1:0] sum;
    } cas_word_t;

    logic [ADC_W-1:0] partner_adc[NUM_CHANNELS];
    logic partner_psel;
    logic partner_penable;
    logic [AXIS_W-1:0] partner_tdata;
    logic partner_tready;
    logic partner_tlast;
    logic partner_tuser;
    logic partner_irq;
    cas_word_t partner_out;
    cas_word_t history[SKEW_HISTORY];
    cas_word_t delayed_q;

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_lane
      assign partner_adc[c] = lane_data[c];
    end
    assign partner_psel = psel && apb_chip == 0;
    assign partner_penable = penable && apb_chip == 0;

    lbf_top #(
        .NUM_CHANNELS(NUM_CHANNELS)
    ) u_partner (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .adc_valid_i    (adc_valid),
        .adc_data_i     (partner_adc),
        .tx_fire_i      (tx_fire),
        .tx_line_i      (tx_line),
        .paddr_i        (paddr),
        .psel_i         (partner_psel),
        .penable_i      (partner_penable),
        .pwrite_i       (pwrite),
        .pwdata_i       (pwdata),
        .pstrb_i        (pstrb),
        .pprot_i        (pprot),
        .pready_o       (partner_pready),
        .prdata_o       (partner_prdata),
        .pslverr_o      (partner_pslverr),
        .m_axis_tdata_o (partner_tdata),
        .m_axis_tvalid_o(partner_tvalid),
        .m_axis_tready_i(partner_tready),
        .m_axis_tlast_o (partner_tlast),
        .m_axis_tuser_o (partner_tuser),
        .cas_valid_i    (bfm_valid),
        .cas_first_i    (bfm_first),
        .cas_tag_i      (bfm_tag),
        .cas_sum_i      (bfm_sum),
        .cas_valid_o    (partner_out.valid),
        .cas_first_o    (partner_out.first),
        .cas_tag_o      (partner_out.tag),
        .cas_sum_o      (partner_out.sum),
        .irq_o          (partner_irq),
        .post_en_i      (post_en)
    );

    lbf_axis_sink #(
        .FILE_NAME("packets_partner.txt")
    ) u_sink (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .tdata_i (partner_tdata),
        .tvalid_i(partner_tvalid),
        .tready_o(partner_tready),
        .tlast_i (partner_tlast),
        .tuser_i (partner_tuser)
    );

    assign partner_errors = u_sink.errors;
    assign first_valid = partner_out.valid;
    assign first_first = partner_out.first;
    assign first_tag = partner_out.tag;
    assign first_sum = partner_out.sum;

    // SKEW DELAY
    // history holds the partner's output of every cycle, and delayed_q drives the next
    // cycle with the output of 2 cas_skew cycles before it.
    always @(posedge clk) begin
      history[cycle%SKEW_HISTORY] <= partner_out;
      delayed_q <= history[(cycle+1-2*cas_skew)%SKEW_HISTORY];
    end

    assign cas_valid_in = (cas_skew == 0) ? partner_out.valid : delayed_q.valid;
    assign cas_first_in = (cas_skew == 0) ? partner_out.first : delayed_q.first;
    assign cas_tag_in = (cas_skew == 0) ? partner_out.tag : delayed_q.tag;
    assign cas_sum_in = (cas_skew == 0) ? partner_out.sum : delayed_q.sum;
  end

  initial begin
    log_file = $fopen("tb.log", "w");
    fire_file = $fopen("fires.txt", "w");
    errors = 0;
    irq_q = 1'b0;
    apb_chip = NUM_CHIPS - 1;
    cas_skew = 0;
    cycle = 0;
    release_cycle = 0;
  end

  final begin
    $fclose(log_file);
    $fclose(fire_file);
  end

  function automatic void note(input string text);
    $fdisplay(log_file, "%0d %0d: %s", cycle, period_q - origin, text);
  endfunction

  function automatic void fail(input string text);
    errors++;
    note({"ERROR ", text});
    $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // At a rising edge, cycle is the number of the cycle that ends there.
  always @(negedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      $fflush;
      $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
    end
    if (rst_n && tx_fire) begin
      note($sformatf("fire line %0d", tx_line));
      if (cycle >= release_cycle + 2) $fdisplay(fire_file, "%0d %0d", period_q - dut_base, tx_line);
    end
    if (rst_n && irq !== irq_q) note($sformatf("irq %0b", irq));
    irq_q <= irq;

    // Nothing is accepted or offered in reset and in the two cycles after it. The first
    // cycle of the run is left out.
    if ((!rst_n || cycle < release_cycle + 2) && cycle > 1) begin
      if (our_pready === 1'b1 || partner_pready === 1'b1)
        fail("pready_o high in reset or right after it");
      if (tvalid === 1'b1 || partner_tvalid === 1'b1)
        fail("m_axis_tvalid_o high in reset or right after it");
      if (cas_valid_out === 1'b1 || first_valid === 1'b1)
        fail("cas_valid_o high in reset or right after it");
      if (irq === 1'b1) fail("irq_o high in reset or right after it");
      if (our_pslverr !== 1'b0 || our_prdata !== '0)
        fail("pslverr_o or prdata_o not zero in reset or right after it");
      if (tlast !== 1'b0 || tuser !== 1'b0)
        fail("m_axis_tlast_o or m_axis_tuser_o not zero in reset or right after it");
      if (cas_first_out !== 1'b0 || cas_tag_out !== '0 || cas_sum_out !== '0)
        fail("cas_first_o, cas_tag_o or cas_sum_o not zero in reset or right after it");
    end else if (cycle > 1 && ($isunknown(cas_valid_out) || $isunknown(first_valid))) begin
      fail("cas_valid_o unknown");
    end
  end

  // Outputs of our chip that are not at their reset value, every one but m_axis_tdata_o
  function automatic string active_outputs();
    string text;
    text = "";
    if (our_pready !== 1'b0) text = {text, " pready_o"};
    if (our_pslverr !== 1'b0) text = {text, " pslverr_o"};
    if (our_prdata !== '0) text = {text, " prdata_o"};
    if (irq !== 1'b0) text = {text, " irq_o"};
    if (tvalid !== 1'b0) text = {text, " m_axis_tvalid_o"};
    if (tlast !== 1'b0) text = {text, " m_axis_tlast_o"};
    if (tuser !== 1'b0) text = {text, " m_axis_tuser_o"};
    if (cas_valid_out !== 1'b0) text = {text, " cas_valid_o"};
    if (cas_first_out !== 1'b0) text = {text, " cas_first_o"};
    if (cas_tag_out !== '0) text = {text, " cas_tag_o"};
    if (cas_sum_out !== '0) text = {text, " cas_sum_o"};
    return text;
  endfunction

  // SCRIPT COMMANDS
  task automatic assert_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    in_reset = 1'b1;
    u_tx.clear();
  endtask

  task automatic release_reset();
    rst_n <= 1'b1;
    in_reset = 1'b0;
    release_cycle = cycle + 1;
    dut_base_valid = 1'b0;
    u_apb.start_now = 1'b1;
    u_sink.mark("reset");
    u_cascade.mark("reset");
    $fdisplay(fire_file, "# reset");
  endtask

  // Reset in the background, so that a transfer can run across its start or its end. An
  // APB transfer still waiting at the release keeps its own timing.
  task automatic reset_later(input int unsigned delay, input int unsigned cycles);
    fork
      begin
        repeat (delay - 1) @(posedge clk);
        do_reset(cycles);
        if (u_apb.busy) u_apb.start_now = 1'b0;
        note($sformatf("rst_ni high from cycle %0d", release_cycle));
      end
    join_none
  endtask

  task automatic do_reset(input int unsigned cycles);
    assert_reset();
    repeat (cycles) @(posedge clk);
    release_reset();
  endtask

  task automatic wait_periods(input longint periods);
    repeat (2 * periods) @(posedge clk);
  endtask

  task automatic load_bank(input string file_name);
    int file;
    int count;
    int words;
    int unsigned offset;
    logic [31:0] value;
    logic error;
    string line;

    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open bank file %s", file_name);
    words = 0;
    while ($fgets(line, file) > 0) begin
      count = $sscanf(line, "%h %h", offset, value);
      if (count != 2) continue;
      u_apb.write(SHADOW_BASE + APB_ADDR_W'(4 * offset), value, error);
      if (error) fail($sformatf("bank word %h refused with PSLVERR", offset));
      words++;
    end
    $fclose(file);
    note($sformatf("bank %s loaded, %0d words", file_name, words));
  endtask

  task automatic load_adc(input string file_name);
    int file;
    string line;
    logic [ROW_W-1:0] row;

    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open adc file %s", file_name);
    adc_rows.delete();
    while ($fgets(line, file) > 0) begin
      if (line.len() < 3 * NUM_LANES) continue;
      for (int c = 0; c < NUM_LANES; c++)
        row[c*ADC_W+:ADC_W] = ADC_W'(line.substr(3 * c, 3 * c + 2).atohex());
      adc_rows.push_back(row);
    end
    $fclose(file);
    origin = period_q + 2;
    adc_announce = 1'b1;
    note($sformatf("adc %s, %0d periods from period %0d", file_name, adc_rows.size(), origin));
  endtask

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

    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open script %s", file_name);
    while ($fgets(line, file) > 0) begin
      command = "";
      count = $sscanf(line, "%s", command);
      if (count < 1 || command.len() == 0 || command.substr(0, 0) == "#") continue;
      note(line.substr(0, line.len() - 2));

      case (command)
        "apb_write": begin
          c = 32'hF;
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          u_apb.write_strobe(a[APB_ADDR_W-1:0], b, c[3:0], error);
          if (error) fail($sformatf("write %h: unexpected PSLVERR", a));
        end
        "apb_read", "poll": begin
          c = 32'hFFFF_FFFF;
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          forever begin
            u_apb.read(a[APB_ADDR_W-1:0], data, error);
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
        end
        "apb_back_to_back": begin
          void'($sscanf(line, "%s %d", command, number));
          u_apb.back_to_back = (number != 0);
        end
        "apb_expect_error": begin
          c = 32'hF;
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          u_apb.write_strobe(a[APB_ADDR_W-1:0], b, c[3:0], error);
          if (!error) fail($sformatf("write %h: PSLVERR expected", a));
        end
        "load_bank": begin
          void'($sscanf(line, "%s %s", command, text));
          load_bank(text);
        end
        "adc": begin
          void'($sscanf(line, "%s %s", command, text));
          load_adc(text);
        end
        "fire": begin
          void'($sscanf(line, "%s %d %d", command, number, number2));
          if (origin + number <= period_q) fail($sformatf("fire at period %0d is in the past", number));
          u_tx.schedule(origin + number, LINE_INDEX_W'(number2));
        end
        "fire_after": begin
          void'($sscanf(line, "%s %d %d", command, number, number2));
          if (number < 1) $fatal(1, "fire_after needs at least one cycle");
          u_tx.schedule_cycle(cycle + 1 + longint'(number), LINE_INDEX_W'(number2));
        end
        "sink": begin
          void'($sscanf(line, "%s %d %d", command, number, number2));
          u_sink.configure(int'(number), int'(number2));
        end
        "wait": begin
          void'($sscanf(line, "%s %d", command, number));
          wait_periods(number);
        end
        "wait_until": begin
          void'($sscanf(line, "%s %d", command, number));
          while (!(strobe_next && period_next >= origin + number)) @(posedge clk);
          @(posedge clk);
        end
        "wait_cycles": begin
          void'($sscanf(line, "%s %d", command, number));
          repeat (number) @(posedge clk);
        end
        "wait_irq": begin
          while (irq !== 1'b1) @(posedge clk);
        end
        "wait_packets": begin
          void'($sscanf(line, "%s %d", command, number));
          while (u_sink.packets < longint'(number)) @(posedge clk);
        end
        "reset": begin
          void'($sscanf(line, "%s %d", command, number));
          do_reset(int'(number));
        end
        "reset_assert": assert_reset();
        "reset_release": begin
          @(posedge clk);
          release_reset();
        end
        "apb_attempt": begin
          void'($sscanf(line, "%s %h %h %d", command, a, b, number));
          if (!in_reset) $fatal(1, "apb_attempt outside reset");
          u_apb.attempt(a[APB_ADDR_W-1:0], b, int'(number), error);
          if (error) fail($sformatf("write %h in reset: pready_o high", a));
        end
        "ramp": begin
          number = -1;
          count = $sscanf(line, "%s %h %d", command, a, number);
          ramp_start = a[ADC_W-1:0];
          ramp_period = count == 3 ? origin + number : -1;
          if (count == 3 && ramp_period <= period_q) fail($sformatf("ramp at period %0d is in the past", number));
          ramp_request = 1'b1;
          while (ramp_request) @(posedge clk);
        end
        "ramp_off": ramp_en = 1'b0;
        "ramp_error", "ramp_skip", "ramp_repeat": begin
          void'($sscanf(line, "%s %d %d", command, number, number2));
          if (number < 0 || number >= NUM_CHANNELS) $fatal(1, "no lane %0d", number);
          if (origin + number2 <= period_q) fail($sformatf("%s at period %0d is in the past", command, number2));
          case (command)
            "ramp_error": ramp_error_period[OUR_LANE+number] = origin + number2;
            "ramp_skip": ramp_skip_period[OUR_LANE+number] = origin + number2;
            default: ramp_repeat_period[OUR_LANE+number] = origin + number2;
          endcase
        end
        "ramp_stuck": begin
          void'($sscanf(line, "%s %d %d %d %d %d", command, number, a, b, number2, data));
          if (number < 0 || number >= NUM_CHANNELS) $fatal(1, "no lane %0d", number);
          if (origin + number2 <= period_q) fail($sformatf("ramp_stuck at period %0d is in the past", number2));
          stuck_mask[OUR_LANE+number] = ADC_W'(1) << a;
          stuck_value[OUR_LANE+number] = b[0] ? ADC_W'(1) << a : '0;
          stuck_first[OUR_LANE+number] = origin + number2;
          stuck_last[OUR_LANE+number] = origin + longint'(data);
        end
        "strobe": begin
          void'($sscanf(line, "%s %s", command, text));
          if (text != "on" && text != "off") $fatal(1, "strobe on|off, not '%s'", text);
          // The flag changes at a falling edge, clear of the edge that samples it.
          @(negedge clk);
          strobe_on = text == "on";
        end
        "expect_idle": begin
          void'($sscanf(line, "%s %d", command, number));
          repeat (number) begin
            @(posedge clk);
            text = active_outputs();
            if (text.len() != 0) begin
              fail($sformatf("outputs not at their reset value:%s", text));
              break;
            end
          end
        end
        "strobe_gap": begin
          void'($sscanf(line, "%s %d", command, number));
          strobe_gap[origin+number] = 1'b1;
        end
        "strobe_double": begin
          void'($sscanf(line, "%s %d", command, number));
          strobe_double[origin+number] = 1'b1;
        end
        "cascade_line": begin
          void'($sscanf(line, "%s %h %d %h", command, a, number, b));
          u_cascade.send_line(a[CAS_TAG_W-1:0], int'(number), b[SUM_W-1:0]);
        end
        "cascade_play": begin
          int samples;
          void'($sscanf(line, "%s %s %d", command, text, number));
          if (origin + number <= period_q) fail($sformatf("cascade start %0d is in the past", number));
          u_cascade.load(text, origin + number, samples);
          note($sformatf("cascade %s, %0d samples from period %0d", text, samples, number));
        end
        "cascade_stop": begin
          void'($sscanf(line, "%s %d", command, number));
          u_cascade.clear_from(origin + number);
        end
        "cascade_skew": begin
          void'($sscanf(line, "%s %d", command, number));
          if (number < 0 || 2 * number + 2 > SKEW_HISTORY) $fatal(1, "cascade skew %0d", number);
          cas_skew = int'(number);
        end
        "chip": begin
          void'($sscanf(line, "%s %d", command, number));
          if (number < 0 || number >= NUM_CHIPS) $fatal(1, "no chip %0d", number);
          // Switch at a falling edge, where the master's outputs change, so that no chip
          // samples the tail of the previous transfer.
          @(negedge clk);
          apb_chip = int'(number);
        end
        "iq_valid_cut": begin
          void'($sscanf(line, "%s %d", command, number));
          u_dut.u_iq_valid_force.cut(int'(number));
        end
        "iq_valid_release": u_dut.u_iq_valid_force.restore();
        "post_en": begin
          void'($sscanf(line, "%s %d", command, number));
          post_en = number != 0;
        end
        "post_en_after": begin
          void'($sscanf(line, "%s %d %d", command, number, number2));
          if (number < 1) $fatal(1, "post_en_after needs at least one cycle");
          // The strap changes at a falling edge, clear of the edge that samples it.
          fork
            automatic longint unsigned delay = longint'(number);
            automatic logic value = number2 != 0;
            begin
              repeat (delay) @(posedge clk);
              @(negedge clk);
              post_en = value;
            end
          join_none
        end
        "reset_after": begin
          void'($sscanf(line, "%s %d %d", command, number, number2));
          if (number < 1 || number2 < 1) $fatal(1, "reset_after needs at least one cycle");
          reset_later(int'(number), int'(number2));
        end
        "end": break;
        default: $fatal(1, "unknown script command '%s'", command);
      endcase
    end
    $fclose(file);
  endtask

  // MAIN
  initial begin
    string script;

    // A falling edge before the first clock edge resets every flop, the reset synchronizer
    // included, whatever the random initial state, so no assertion samples that state.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    if (!$value$plusargs("post_en=%b", post_en)) post_en = 1'b0;
    if (!$value$plusargs("script=%s", script)) $fatal(1, "no +script=FILE");

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;

    run_script(script);

    errors += u_sink.errors + partner_errors;
    $display("sink: %0d packets, %0d beats, ready low in %0d of %0d cycles (%.1f%%)",
             u_sink.packets, u_sink.beats, u_sink.stall_cycles, u_sink.cycles,
             100.0 * real'(u_sink.stall_cycles) / real'(u_sink.cycles));
    $display("fires issued: %0d, cycles: %0d", u_tx.fires, cycle);
    // Flush the logs, because a fatal end skips the final blocks that close them.
    $fflush;
    if (errors != 0) $fatal(1, "%0d check(s) failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
