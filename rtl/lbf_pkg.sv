// Shared types, sizes and bank layout of the Lawndale-BF beamformer.
package lbf_pkg;

  // SIZES
  localparam int unsigned MAX_CHANNELS = 128;
  localparam int unsigned NUM_BEAMS = 4;
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned NUM_BANKS = 2;

  // TIME BASE
  localparam int unsigned PERIOD_W = 32;  // free-running sample-period count

  // SAMPLES AND BUFFER
  localparam int unsigned ADC_W = 12;
  localparam int unsigned SAMPLE_W = 12;  // signed, after offset removal
  localparam int unsigned BUF_DEPTH = 1024;
  localparam int unsigned BUF_ADDR_W = 10;
  localparam int unsigned BASE_W = 15;  // window base, sample period modulo 2^15
  localparam int unsigned WINDOW_LEN = 8;

  // INTERPOLATE AND SUM
  localparam int unsigned PHASES = 16;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned TAPS = 4;
  localparam int unsigned TAP_OFFSET_W = 3;  // first tap inside the window, 0 to 4
  localparam int unsigned APOD_W = 16;  // unsigned, 1.0 = 2**15
  localparam int unsigned APOD_TABLE_LEN = 64;
  localparam int unsigned APOD_INDEX_W = 6;
  localparam int unsigned SUM_W = 24;

  // LINES
  localparam int unsigned LINE_INDEX_W = 8;
  localparam int unsigned SCAN_ENTRIES = 256;
  localparam int unsigned SCAN_WORDS = 16;
  localparam int unsigned GEN_W = 16;
  localparam int unsigned INDEX_W = 13;  // sample index inside a line
  localparam int unsigned NSAMP_W = 14;  // sample count, up to 8192
  localparam int unsigned MAX_LINE_SAMPLES = 8192;
  localparam int unsigned MASKED_W = 23;  // masked channel-beam samples of a line, up to 2^22
  localparam int unsigned BLOCK_LEN = 128;
  localparam int unsigned FFT_LEN = 256;
  localparam int unsigned BIN_W = 7;  // bin address on one FFT lane
  localparam int unsigned MAX_PARTITIONS = 4;
  localparam int unsigned DISCARD_W = 9;
  localparam int unsigned BLOCK_INDEX_W = 7;  // up to 68 blocks
  localparam int unsigned LATENCY_W = 10;
  localparam int unsigned L_MIN = 464;
  localparam int unsigned L_MAX = 719;
  localparam int unsigned FRONT_GAP = 256;  // G
  localparam int unsigned PRI_MIN = 1280;
  localparam int unsigned FE_LEAD = 8;  // delay generator output to framer input, periods
  localparam int unsigned SLOT_LEAD = 2;  // framer input to first block slot, periods
  localparam int unsigned WINDOW_FILL = 32;  // window fill ahead of a line's first sample, periods

  // GEOMETRY, in sample units (one sample of path is c / 32 MHz)
  localparam int unsigned POS_W = 16;  // s11.4
  localparam int unsigned POS_FRAC = 4;
  localparam int unsigned DIR_W = 32;  // s1.30
  localparam int unsigned DIR_FRAC = 30;
  localparam int unsigned T0_W = 16;  // s11.4
  localparam int unsigned DEPTH_W = 12;  // start depth r0, u11.1
  localparam int unsigned START_DEPTH_MIN = 32;  // 16 samples

  // BACK END
  localparam int unsigned CPLX_W = 24;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned COEF_LAT = 2;  // spectrum read request to data, cycles
  localparam int unsigned RF_W = 24;
  localparam int unsigned GAIN_W = 16;  // u4.12
  localparam int unsigned GAIN_TABLE_LEN = 64;
  localparam int unsigned IQ_W = 16;
  localparam int unsigned CAS_TAG_W = 12;  // line index in 7:0, generation 3:0 in 11:8
  localparam int unsigned CAS_K_MAX = 32;  // cascade latency, sample periods
  localparam int unsigned CAS_K_W = 6;
  localparam int unsigned CAS_LEAD = 2;  // partner input register and adder, periods
  localparam int unsigned CAS_FIFO_DEPTH = 64;
  localparam int unsigned CAS_RECORDS = 4;  // our last admitted lines known to the matching
  localparam int unsigned CAS_INDEX_W = 14;  // partner sample index, saturating

  // OUTPUT
  localparam int unsigned AXIS_W = 64;
  localparam int unsigned HEADER_BEATS = 2;
  localparam int unsigned FIFO_DEPTH = 256;

  // APB AND BANK LAYOUT, byte addresses and word offsets
  localparam int unsigned APB_ADDR_W = 18;
  localparam logic [APB_ADDR_W-1:0] SHADOW_BASE = 18'h1_0000;
  localparam int unsigned BANK_WORD_W = 13;
  localparam logic [BANK_WORD_W-1:0] SCAN_OFS = 13'h0000;
  localparam logic [BANK_WORD_W-1:0] ELEM_OFS = 13'h1000;
  localparam logic [BANK_WORD_W-1:0] APOD_OFS = 13'h1080;
  localparam logic [BANK_WORD_W-1:0] GAIN_OFS = 13'h10C0;
  localparam logic [BANK_WORD_W-1:0] BREG_OFS = 13'h1100;
  localparam logic [BANK_WORD_W-1:0] SPEC_OFS = 13'h1400;
  localparam int unsigned BREG_WORDS = 16;
  localparam int unsigned SPEC_WORDS = MAX_PARTITIONS * FFT_LEN;

  typedef enum logic [1:0] {
    DEC_NONE = 2'd0,  // reserved, an entry with it is invalid
    DEC_2 = 2'd1,
    DEC_4 = 2'd2,
    DEC_8 = 2'd3
  } lbf_dec_e;

  typedef enum logic [1:0] {
    BANK_0 = 2'd0,
    BANK_1 = 2'd1,
    BANK_SELFTEST = 2'd2
  } lbf_bank_e;

  // TIME BASE
  typedef struct packed {
    logic tick;  // first cycle of a sample period, the ADC strobe cycle
    logic [PERIOD_W-1:0] period;
  } lbf_timebase_t;

  // GEOMETRY AND SCAN ENTRY
  typedef struct packed {
    logic signed [POS_W-1:0] z;
    logic signed [POS_W-1:0] x;
  } lbf_point_t;

  typedef struct packed {
    logic signed [DIR_W-1:0] cos_theta;
    logic signed [DIR_W-1:0] sin_theta;
    lbf_point_t origin;
  } lbf_beam_geom_t;

  typedef struct packed {
    lbf_beam_geom_t [NUM_BEAMS-1:0] beam;
    logic [LATENCY_W-1:0] latency;
    logic signed [T0_W-1:0] t0;
    logic [DISCARD_W-1:0] discard;
    logic [1:0] partitions_m1;
    lbf_dec_e decimation;
    logic [NSAMP_W-1:0] num_samples;
  } lbf_scan_entry_t;

  typedef logic [SCAN_WORDS-1:0][31:0] lbf_scan_words_t;

  typedef struct packed {
    logic [3:0] output_shift;
    logic [15:0] nco_step;
    logic [15:0] aperture_slope;  // 1 / (2 F#), u2.14
    logic [DEPTH_W-1:0] start_depth;
    logic [LINE_INDEX_W:0] num_lines;
  } lbf_bank_regs_t;

  // LINE DESCRIPTOR
  typedef struct packed {
    logic [PERIOD_W-1:0] fire_period;
    logic [BLOCK_INDEX_W-1:0] num_blocks;
    lbf_scan_entry_t entry;
    lbf_bank_e bank;
    logic [GEN_W-1:0] generation;
    logic [LINE_INDEX_W-1:0] line_index;
  } lbf_desc_t;

  typedef struct packed {
    logic cascade_overflow;
    logic cascade_mismatch;
    logic [MASKED_W-1:0] masked_taps;
    logic trk_fault;
    logic cascade_late;
  } lbf_line_status_t;

  typedef struct packed {
    logic overflow;
    logic mismatch;
    logic late;
  } lbf_cas_status_t;

  // PERIOD-RATE STREAMS
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [INDEX_W-1:0] index;
    logic first;
    logic last;
  } lbf_tag_t;

  typedef struct packed {
    logic mute;
    logic [TAP_OFFSET_W-1:0] offset;
    logic [PHASE_W-1:0] phase;
  } lbf_tap_sel_t;

  typedef struct packed {
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } lbf_iq_t;

  // BLOCK STREAMS
  typedef struct packed {
    logic signed [CPLX_W-1:0] im;
    logic signed [CPLX_W-1:0] re;
  } lbf_cplx_t;

  typedef lbf_cplx_t [1:0] lbf_cplx_pair_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BLOCK_INDEX_W-1:0] block;
    logic stream;  // 0: beam 0 + j beam 1, 1: beam 2 + j beam 3
    logic first_block;
    logic last_block;
    logic sop;  // first cycle of the 128-cycle block
    logic eop;
  } lbf_blk_tag_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] im;
    logic signed [COEF_W-1:0] re;
  } lbf_coef_t;

  typedef lbf_coef_t [1:0][MAX_PARTITIONS-1:0] lbf_coef_set_t;  // [lane][partition]

  // SCAN ENTRY WORDS
  function automatic lbf_scan_entry_t lbf_decode_scan(lbf_scan_words_t words);
    lbf_scan_entry_t entry;
    entry.num_samples = words[0][13:0];
    entry.decimation = lbf_dec_e'(words[0][15:14]);
    entry.partitions_m1 = words[0][17:16];
    entry.discard = words[0][26:18];
    entry.t0 = words[1][15:0];
    entry.latency = words[1][25:16];
    for (int b = 0; b < NUM_BEAMS; b++) begin
      entry.beam[b].origin = words[2+3*b];
      entry.beam[b].sin_theta = words[3+3*b];
      entry.beam[b].cos_theta = words[4+3*b];
    end
    return entry;
  endfunction

  function automatic logic [BLOCK_INDEX_W-1:0] lbf_num_blocks(lbf_scan_entry_t entry);
    logic [NSAMP_W:0] span;
    span = {1'b0, entry.num_samples} + NSAMP_W'(entry.discard) - 1'b1;
    return BLOCK_INDEX_W'(span >> 7) + 1'b1;
  endfunction

  function automatic logic [NSAMP_W-1:0] lbf_decimation_factor(lbf_dec_e decimation);
    return NSAMP_W'(1) << decimation;
  endfunction

endpackage
