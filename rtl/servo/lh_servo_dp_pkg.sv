// Servo datapath widths, operand type and sequencer steps, used inside lh_servo only
package lh_servo_dp_pkg;

  // Addend in 2^-32 ns, and the seconds of a step command
  localparam int ADDEND_W = 40;
  localparam int STEP_SEC_W = 48;

  // Adder operands, summed in two halves
  localparam int WIDE_W = 68;
  localparam int HALF_W = WIDE_W / 2;

  // Anchor spacing 1..16 Sync intervals, and the rate shift 24 + L, 8..27 for L = -16..3
  localparam int SPACING_MAX = 16;
  localparam int SPACING_W = $clog2(SPACING_MAX + 1);
  localparam int SHIFT_MAX = 27;
  localparam int SHIFT_W = $clog2(SHIFT_MAX + 1);

  // Seconds of a step of -3..2 s, found by comparing it with -2..2 s
  localparam int STEP_SECS_W = 3;
  localparam int SEC_CMP = 5;
  localparam int SEC_INDEX_W = $clog2(SEC_CMP);

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [5:0] {
    S_IDLE,
    S_SUM,
    S_DIFF,
    S_DELAY_NEW,
    S_ERROR,
    S_ABS,
    S_CMP_STEP,
    S_DISPATCH,
    S_DMS,
    S_MUL_RECIP,
    S_MUL_RATE_Q,
    S_NEG_Q,
    S_FBASE_NEW,
    S_CMP_FLOOR,
    S_MUL_DEV,
    S_CMP_DEV,
    S_OUTLIER,
    S_CMP_WINDOW,
    S_DEV_DIFF,
    S_DEV_NEW,
    S_MUL_RATE_E,
    S_NEG_E,
    S_MUL_KI,
    S_INT_TERM,
    S_MUL_KP,
    S_PROP_TERM,
    S_SUM_BASE,
    S_SUM_INT,
    S_INTEG,
    S_SUM_PROP,
    S_FAVG_SUM,
    S_FAVG_DIFF,
    S_FAVG_NEW,
    S_NEG_OFFSET,
    S_CMP_SEC,
    S_STEP_NS,
    S_COARSE_SEC,
    S_COARSE_NS,
    S_LOAD_FBASE,
    S_LOAD_FAVG,
    S_CLAMP_LO,
    S_CLAMP_HI,
    S_CLAMP_SEL,
    S_WAIT,
    S_LINK_DIFF,
    S_LINK_NEW
  } step_e;

  function automatic wide_t widen(input logic signed [63:0] value);
    return WIDE_W'(value);
  endfunction

endpackage
