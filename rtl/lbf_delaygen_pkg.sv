// Widths and state of the delay generator.
package lbf_delaygen_pkg;

  import lbf_pkg::*;

  // WIDTHS
  localparam int unsigned ROOT_W = 18;  // Q, the root part of the delay, 1/16 sample
  localparam int unsigned ROOT_MAX = 2 ** 17;  // largest Q of a legal line
  localparam int unsigned STEP_W = 5;  // last step of Q, -8 to 8
  localparam int unsigned RES_W = 28;  // residual arithmetic, wraps modulo 2**28
  localparam int unsigned DIFF_W = POS_W + 1;  // origin minus element
  localparam int unsigned RADICAND_W = 40;  // Z, at most 2**38 on a legal line
  localparam int unsigned SQRT_W = RADICAND_W / 2;
  localparam int unsigned DELAY_W = 20;  // q, signed
  localparam int unsigned TAP_POS_W = DELAY_W - PHASE_W;  // i = q >> 4
  localparam int unsigned REL_W = 16;  // period relative to sample 0

  // TIMING
  localparam int unsigned INIT_LEAD = FRONT_GAP;  // initializer start before sample 0
  localparam int unsigned SEED_LEAD = WINDOW_FILL + 1;  // window bases take m(0)
  localparam int signed STEP_MAX = 8;

  // SELF-TEST BANK
  localparam int signed SELFTEST_PITCH = 96;  // element pitch, 1/16 sample
  localparam int unsigned SELFTEST_GROUP_W = 4;  // 16 channels share the positions
  localparam logic [DEPTH_W-1:0] SELFTEST_DEPTH = DEPTH_W'(32);

  // Element of a channel in the self-test bank, on a line centred on the origin
  function automatic lbf_point_t selftest_element(logic [SELFTEST_GROUP_W-1:0] position);
    lbf_point_t element;
    element.x = POS_W'(SELFTEST_PITCH / 2 * (2 * int'(position) - (2 ** SELFTEST_GROUP_W - 1)));
    element.z = '0;
    return element;
  endfunction

  // TRACKER STATE
  typedef struct packed {
    logic fault;
    logic signed [STEP_W-1:0] step;
    logic signed [DELAY_W-1:0] delay;  // q
    logic [RES_W-1:0] residual;
    logic [RES_W-1:0] projection;
  } lbf_dg_state_t;

endpackage
