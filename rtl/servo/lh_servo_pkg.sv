// Servo settings, status and internal types
package lh_servo_pkg;

  import lh_pkg::CNT_W;
  import lh_pkg::ival_t;

  // Cycles from a measurement to its results
  localparam int SERVO_LATENCY = 160;
  // Cycles from the holdover timeout to the holdover status
  localparam int HOLD_LATENCY = 16;
  // Cycles from the start of a link delay run to its commit
  localparam int LINK_RUN_CYCLES = 6;
  localparam int HOLD_PRESCALE_W = 10;

  typedef enum logic [2:0] {
    SERVO_START    = 3'd0,
    SERVO_FREQ     = 3'd1,
    SERVO_DELAY    = 3'd2,
    SERVO_TRACK    = 3'd3,
    SERVO_HOLDOVER = 3'd4
  } servo_state_e;

  // Frequencies in 2^-48 ns per cycle
  typedef logic signed [63:0] freq_t;

  typedef struct packed {
    logic        enable;
    logic [15:0] kp_acq;
    logic [15:0] ki_acq;
    logic [15:0] kp_trk;
    logic [15:0] ki_trk;
    logic [3:0]  delay_shift;
    logic [3:0]  favg_shift;
    logic [31:0] step_thresh;
    logic [31:0] lock_window;
    logic [7:0]  lock_count;
    logic [7:0]  outlier_mult;
    logic [31:0] outlier_floor;
    logic [7:0]  outlier_max;
    logic [31:0] holdover_timeout;
  } servo_cfg_t;

  typedef struct packed {
    servo_state_e     state;
    logic             locked;
    logic             holdover;
    logic             step_wait;
    ival_t            last_offset;
    ival_t            delay;
    logic             delay_valid;
    logic [39:0]      freq;
    freq_t            fbase;
    freq_t            favg;
    freq_t            integ;
    logic [31:0]      dev;
    logic [CNT_W-1:0] cnt_update;
    logic [CNT_W-1:0] cnt_drop_epoch;
    logic [CNT_W-1:0] cnt_drop_interval;
    logic [CNT_W-1:0] cnt_drop_busy;
    logic [CNT_W-1:0] cnt_freq_skip;
    logic [CNT_W-1:0] cnt_outlier;
    logic [CNT_W-1:0] cnt_clamp;
    logic [CNT_W-1:0] cnt_step;
    logic [CNT_W-1:0] cnt_step_refused;
    logic [CNT_W-1:0] cnt_extern_step;
    logic [CNT_W-1:0] cnt_holdover;
    logic             link_wait;
    logic [CNT_W-1:0] cnt_link;
    logic [CNT_W-1:0] cnt_link_drop;
    logic             evt_holdover;
    logic             evt_step;
    logic             evt_lock;
    logic             upd_valid;
    ival_t            upd_offset;
    freq_t            upd_freq;
  } servo_sts_t;

  // Outcome of one run of the datapath, applied when it commits
  typedef enum logic [2:0] {
    OUTCOME_NONE    = 3'd0,
    OUTCOME_ANCHOR  = 3'd1,
    OUTCOME_SKIP    = 3'd2,
    OUTCOME_FREQ    = 3'd3,
    OUTCOME_STEP    = 3'd4,
    OUTCOME_OUTLIER = 3'd5,
    OUTCOME_TRACK   = 3'd6,
    OUTCOME_HOLD    = 3'd7
  } servo_outcome_e;

endpackage
