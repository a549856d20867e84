// Test line, synthetic echo and states of the self-test.
package lbf_selftest_pkg;

  import lbf_pkg::*;

  // TIMING, in sample periods
  localparam int unsigned REL_W = 14;  // period relative to the test fire, signed
  localparam int unsigned ECHO_LEAD = 16;
  localparam int unsigned ECHO_END = 768;  // first period after the injection, L + N
  localparam int unsigned TIMEOUT = 4096;

  // TEST LINE
  localparam logic [NSAMP_W-1:0] TEST_SAMPLES = NSAMP_W'(256);
  localparam logic [LATENCY_W-1:0] TEST_LATENCY = LATENCY_W'(512);
  localparam logic signed [DIR_W-1:0] TEST_SIN[NUM_BEAMS] = '{
      -DIR_W'(28107284),
      -DIR_W'(9370046),
      DIR_W'(9370046),
      DIR_W'(28107284)
  };
  localparam logic signed [DIR_W-1:0] TEST_COS[NUM_BEAMS] = '{
      DIR_W'(1073373879),
      DIR_W'(1073700939),
      DIR_W'(1073700939),
      DIR_W'(1073373879)
  };

  // SYNTHETIC ECHO
  localparam int unsigned ECHO_LANES = 16;
  localparam int unsigned PULSE_LEN = 5;
  localparam int unsigned ARRIVAL_W = 7;
  localparam logic signed [SAMPLE_W-1:0] PULSE[PULSE_LEN] = '{
      -SAMPLE_W'(400),
      SAMPLE_W'(900),
      SAMPLE_W'(1800),
      SAMPLE_W'(900),
      -SAMPLE_W'(400)
  };
  // Period of the pulse peak on lanes 0 to 15, relative to the test fire.
  localparam logic [ARRIVAL_W-1:0] ARRIVAL[ECHO_LANES] = '{
      7'd101,
      7'd97,
      7'd92,
      7'd89,
      7'd86,
      7'd83,
      7'd81,
      7'd80,
      7'd80,
      7'd81,
      7'd82,
      7'd85,
      7'd88,
      7'd91,
      7'd95,
      7'd99
  };
  localparam logic signed [SAMPLE_W-1:0] LEVEL_EVEN_PAIR = SAMPLE_W'(682);
  localparam logic signed [SAMPLE_W-1:0] LEVEL_ODD_PAIR = SAMPLE_W'(341);
  // Lane c carries the level of lane c mod 16 times the factor of its group of 16 lanes.
  // Lanes c and c + 16 have the same aperture and weights, and the factors of groups 1 to 7
  // add up to zero, so the constant lanes cancel exactly in the 128-channel build.
  localparam int unsigned LEVEL_GROUPS = MAX_CHANNELS / ECHO_LANES;
  localparam int signed LEVEL_FACTOR[LEVEL_GROUPS] = '{0, 1, 1, -2, 1, -1, 1, -1};

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_WAIT = 2'd1,
    ST_LEAD = 2'd2,
    ST_LINE = 2'd3
  } lbf_selftest_e;

  typedef struct packed {
    logic timeout;
    logic fail;
    logic pass;
    logic done;
    logic running;
  } lbf_selftest_status_t;

  function automatic lbf_scan_entry_t test_entry();
    lbf_scan_entry_t entry;
    entry = '0;
    entry.num_samples = TEST_SAMPLES;
    entry.decimation = DEC_8;
    entry.partitions_m1 = '0;
    entry.discard = '0;
    entry.t0 = '0;
    entry.latency = TEST_LATENCY;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      entry.beam[b].sin_theta = TEST_SIN[b];
      entry.beam[b].cos_theta = TEST_COS[b];
    end
    return entry;
  endfunction

endpackage
