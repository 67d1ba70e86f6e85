// Testbench harness of lh_servo: clock, flattened ports and cycle watchdog
module tb_lh_servo;
  import lh_pkg::*;
  import lh_servo_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;

  logic               clk;
  logic               rst_n;
  logic               restart;

  // Settings
  logic               cfg_enable;
  logic        [15:0] cfg_kp_acq;
  logic        [15:0] cfg_ki_acq;
  logic        [15:0] cfg_kp_trk;
  logic        [15:0] cfg_ki_trk;
  logic        [ 3:0] cfg_delay_shift;
  logic        [ 3:0] cfg_favg_shift;
  logic        [31:0] cfg_step_thresh;
  logic        [31:0] cfg_lock_window;
  logic        [ 7:0] cfg_lock_count;
  logic        [ 7:0] cfg_outlier_mult;
  logic        [31:0] cfg_outlier_floor;
  logic        [ 7:0] cfg_outlier_max;
  logic        [31:0] cfg_holdover_timeout;

  // Time bus and counter status, as the stand-in for lh_tod drives them
  logic        [47:0] tod_sec;
  logic        [31:0] tod_ns;
  logic        [15:0] tod_subns;
  logic        [ 3:0] tod_epoch;
  logic               tod_sec_edge;
  logic               tod_stepped;
  logic        [39:0] tsts_addend;
  logic        [39:0] tsts_addend_min;
  logic        [39:0] tsts_addend_max;
  logic               tsts_evt_servo_taken;
  logic               tsts_evt_servo_refused;

  // Measurement
  logic               meas_valid;
  logic               meas_coarse;
  logic        [63:0] meas_ms;
  logic        [63:0] meas_sm;
  logic               meas_sm_fresh;
  logic        [15:0] meas_seq_id;
  logic        [15:0] meas_sm_seq_id;
  logic        [ 7:0] meas_log_interval;
  logic        [ 3:0] meas_epoch;
  logic        [47:0] meas_coarse_sec;
  logic        [31:0] meas_coarse_ns;
  logic        [15:0] meas_coarse_subns;

  // Delay mechanism and link delay samples
  logic               p2p;
  logic               link_valid;
  logic        [63:0] link_delay;
  logic        [15:0] link_seq_id;

  servo_cfg_t         cfg;
  tod_bus_t           tod;
  tod_sts_t           tod_sts;
  ptp_meas_t          meas;
  link_sample_t       link;
  servo_cmd_t         cmd;
  servo_sts_t         sts;

  // Commands and status, flattened
  logic               cmd_own;
  logic               cmd_addend_wr;
  logic        [39:0] cmd_addend;
  logic               cmd_step_wr;
  logic        [47:0] cmd_step_sec;
  logic        [31:0] cmd_step_ns;
  logic        [15:0] cmd_step_subns;
  logic        [ 2:0] sts_state;
  logic               sts_locked;
  logic               sts_holdover;
  logic               sts_step_wait;
  logic        [63:0] sts_last_offset;
  logic        [63:0] sts_delay;
  logic               sts_delay_valid;
  logic        [39:0] sts_freq;
  logic        [63:0] sts_fbase;
  logic        [63:0] sts_favg;
  logic        [63:0] sts_integ;
  logic        [31:0] sts_dev;
  logic        [31:0] sts_cnt_update;
  logic        [31:0] sts_cnt_drop_epoch;
  logic        [31:0] sts_cnt_drop_interval;
  logic        [31:0] sts_cnt_drop_busy;
  logic        [31:0] sts_cnt_freq_skip;
  logic        [31:0] sts_cnt_outlier;
  logic        [31:0] sts_cnt_clamp;
  logic        [31:0] sts_cnt_step;
  logic        [31:0] sts_cnt_step_refused;
  logic        [31:0] sts_cnt_extern_step;
  logic        [31:0] sts_cnt_holdover;
  logic               sts_link_wait;
  logic        [31:0] sts_cnt_link;
  logic        [31:0] sts_cnt_link_drop;
  logic               sts_evt_holdover;
  logic               sts_evt_step;
  logic               sts_evt_lock;
  logic               sts_upd_valid;
  logic        [63:0] sts_upd_offset;
  logic        [63:0] sts_upd_freq;

  int unsigned        cycles;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  always_comb begin
    cfg                  = '0;
    cfg.enable           = cfg_enable;
    cfg.kp_acq           = cfg_kp_acq;
    cfg.ki_acq           = cfg_ki_acq;
    cfg.kp_trk           = cfg_kp_trk;
    cfg.ki_trk           = cfg_ki_trk;
    cfg.delay_shift      = cfg_delay_shift;
    cfg.favg_shift       = cfg_favg_shift;
    cfg.step_thresh      = cfg_step_thresh;
    cfg.lock_window      = cfg_lock_window;
    cfg.lock_count       = cfg_lock_count;
    cfg.outlier_mult     = cfg_outlier_mult;
    cfg.outlier_floor    = cfg_outlier_floor;
    cfg.outlier_max      = cfg_outlier_max;
    cfg.holdover_timeout = cfg_holdover_timeout;
  end

  always_comb begin
    tod                   = '0;
    tod.now.sec           = tod_sec;
    tod.now.ns            = tod_ns;
    tod.now.subns         = tod_subns;
    tod.epoch             = tod_epoch;
    tod.sec_edge          = tod_sec_edge;
    tod.stepped           = tod_stepped;
    tod_sts               = '0;
    tod_sts.addend        = tsts_addend;
    tod_sts.addend_min    = tsts_addend_min;
    tod_sts.addend_max    = tsts_addend_max;
    tod_sts.evt_servo_taken = tsts_evt_servo_taken;
    tod_sts.evt_servo_refused = tsts_evt_servo_refused;
  end

  always_comb begin
    meas              = '0;
    meas.coarse       = meas_coarse;
    meas.ms           = meas_ms;
    meas.sm           = meas_sm;
    meas.sm_fresh     = meas_sm_fresh;
    meas.seq_id       = meas_seq_id;
    meas.sm_seq_id    = meas_sm_seq_id;
    meas.log_interval = meas_log_interval;
    meas.epoch        = meas_epoch;
    meas.coarse_sec   = meas_coarse_sec;
    meas.coarse_ns    = meas_coarse_ns;
    meas.coarse_subns = meas_coarse_subns;
  end

  always_comb begin
    link        = '0;
    link.delay  = link_delay;
    link.seq_id = link_seq_id;
  end

  lh_servo dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_tod       (tod),
      .i_tod_sts   (tod_sts),
      .i_cfg       (cfg),
      .i_restart   (restart),
      .i_meas_valid(meas_valid),
      .i_meas      (meas),
      .i_p2p       (p2p),
      .i_link_valid(link_valid),
      .i_link      (link),
      .o_cmd       (cmd),
      .o_sts       (sts)
  );

  assign cmd_own = cmd.own;
  assign cmd_addend_wr = cmd.addend_wr;
  assign cmd_addend = cmd.addend;
  assign cmd_step_wr = cmd.step_wr;
  assign cmd_step_sec = cmd.step_sec;
  assign cmd_step_ns = cmd.step_ns;
  assign cmd_step_subns = cmd.step_subns;
  assign sts_state = sts.state;
  assign sts_locked = sts.locked;
  assign sts_holdover = sts.holdover;
  assign sts_step_wait = sts.step_wait;
  assign sts_last_offset = sts.last_offset;
  assign sts_delay = sts.delay;
  assign sts_delay_valid = sts.delay_valid;
  assign sts_freq = sts.freq;
  assign sts_fbase = sts.fbase;
  assign sts_favg = sts.favg;
  assign sts_integ = sts.integ;
  assign sts_dev = sts.dev;
  assign sts_cnt_update = sts.cnt_update;
  assign sts_cnt_drop_epoch = sts.cnt_drop_epoch;
  assign sts_cnt_drop_interval = sts.cnt_drop_interval;
  assign sts_cnt_drop_busy = sts.cnt_drop_busy;
  assign sts_cnt_freq_skip = sts.cnt_freq_skip;
  assign sts_cnt_outlier = sts.cnt_outlier;
  assign sts_cnt_clamp = sts.cnt_clamp;
  assign sts_cnt_step = sts.cnt_step;
  assign sts_cnt_step_refused = sts.cnt_step_refused;
  assign sts_cnt_extern_step = sts.cnt_extern_step;
  assign sts_cnt_holdover = sts.cnt_holdover;
  assign sts_link_wait = sts.link_wait;
  assign sts_cnt_link = sts.cnt_link;
  assign sts_cnt_link_drop = sts.cnt_link_drop;
  assign sts_evt_holdover = sts.evt_holdover;
  assign sts_evt_step = sts.evt_step;
  assign sts_evt_lock = sts.evt_lock;
  assign sts_upd_valid = sts.upd_valid;
  assign sts_upd_offset = sts.upd_offset;
  assign sts_upd_freq = sts.upd_freq;

  // Cycle watchdog over the whole run
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

endmodule
