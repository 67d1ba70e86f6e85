// Testbench harness of lh_tod: clock, flattened ports and cycle watchdog
module tb_lh_tod;
  import lh_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;

  logic               clk;
  logic               rst_n;

  // Configuration, driven field by field
  logic        [39:0] cfg_addend;
  logic               cfg_addend_wr;
  logic        [39:0] cfg_addend_min;
  logic        [39:0] cfg_addend_max;
  logic               cfg_clamp_wr;
  logic        [47:0] cfg_step_sec;
  logic        [31:0] cfg_step_ns;
  logic        [15:0] cfg_step_subns;
  logic               cfg_step_wr;
  logic        [47:0] cfg_set_sec;
  logic        [31:0] cfg_set_ns;
  logic        [15:0] cfg_set_subns;
  logic               cfg_set_wr;
  logic        [63:0] cfg_slew_amt;
  logic               cfg_slew_wr;
  logic        [31:0] cfg_slew_rate;
  logic        [15:0] cfg_utc_pending;
  logic        [47:0] cfg_utc_apply_sec;
  logic               cfg_utc_wr;
  logic               cfg_snap_req;

  // Servo commands
  logic               srv_own;
  logic               srv_addend_wr;
  logic        [39:0] srv_addend;
  logic               srv_step_wr;
  logic        [47:0] srv_step_sec;
  logic        [31:0] srv_step_ns;
  logic        [15:0] srv_step_subns;

  tod_cfg_t           cfg;
  servo_cmd_t         servo;
  tod_bus_t           tod;
  elapsed_t           elapsed;
  tod_sts_t           sts;

  // Bus and status, flattened
  logic        [47:0] tod_sec;
  logic        [31:0] tod_ns;
  logic        [15:0] tod_subns;
  logic        [ 3:0] tod_epoch;
  logic               tod_sec_edge;
  logic               tod_stepped;
  logic        [39:0] sts_addend;
  logic        [15:0] sts_utc_offset;
  logic        [47:0] sts_utc_sec;
  logic               sts_utc_pending;
  logic               sts_slew_active;
  logic        [63:0] sts_slew_remain;
  logic        [47:0] sts_snap_sec;
  logic        [31:0] sts_snap_ns;
  logic        [15:0] sts_snap_subns;
  logic        [ 3:0] sts_snap_epoch;
  logic        [47:0] sts_snap_utc_sec;
  logic               sts_snap_valid;
  logic        [31:0] sts_cnt_step;
  logic        [31:0] sts_cnt_set;
  logic        [31:0] sts_cnt_refused;
  logic        [31:0] sts_cnt_clamp;
  logic               sts_evt_refused;
  logic               sts_evt_snap;
  logic        [39:0] sts_addend_min;
  logic        [39:0] sts_addend_max;
  logic               sts_evt_servo_taken;
  logic               sts_evt_servo_refused;
  logic        [63:0] elapsed_count;
  logic               elapsed_mark_valid;
  logic        [63:0] elapsed_mark;

  int unsigned        cycles;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  always_comb begin
    cfg               = '0;
    cfg.addend        = cfg_addend;
    cfg.addend_wr     = cfg_addend_wr;
    cfg.addend_min    = cfg_addend_min;
    cfg.addend_max    = cfg_addend_max;
    cfg.clamp_wr      = cfg_clamp_wr;
    cfg.step_sec      = cfg_step_sec;
    cfg.step_ns       = cfg_step_ns;
    cfg.step_subns    = cfg_step_subns;
    cfg.step_wr       = cfg_step_wr;
    cfg.set_time      = {cfg_set_sec, cfg_set_ns, cfg_set_subns};
    cfg.set_wr        = cfg_set_wr;
    cfg.slew_amt      = cfg_slew_amt;
    cfg.slew_wr       = cfg_slew_wr;
    cfg.slew_rate     = cfg_slew_rate;
    cfg.utc_pending   = cfg_utc_pending;
    cfg.utc_apply_sec = cfg_utc_apply_sec;
    cfg.utc_wr        = cfg_utc_wr;
    cfg.snap_req      = cfg_snap_req;
    servo.own         = srv_own;
    servo.addend_wr   = srv_addend_wr;
    servo.addend      = srv_addend;
    servo.step_wr     = srv_step_wr;
    servo.step_sec    = srv_step_sec;
    servo.step_ns     = srv_step_ns;
    servo.step_subns  = srv_step_subns;
  end

  lh_tod dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cfg    (cfg),
      .i_servo  (servo),
      .o_tod    (tod),
      .o_elapsed(elapsed),
      .o_sts    (sts)
  );

  assign tod_sec = tod.now.sec;
  assign tod_ns = tod.now.ns;
  assign tod_subns = tod.now.subns;
  assign tod_epoch = tod.epoch;
  assign tod_sec_edge = tod.sec_edge;
  assign tod_stepped = tod.stepped;
  assign sts_addend = sts.addend;
  assign sts_utc_offset = sts.utc_offset;
  assign sts_utc_sec = sts.utc_sec;
  assign sts_utc_pending = sts.utc_pending;
  assign sts_slew_active = sts.slew_active;
  assign sts_slew_remain = sts.slew_remain;
  assign sts_snap_sec = sts.snap_time.sec;
  assign sts_snap_ns = sts.snap_time.ns;
  assign sts_snap_subns = sts.snap_time.subns;
  assign sts_snap_epoch = sts.snap_epoch;
  assign sts_snap_utc_sec = sts.snap_utc_sec;
  assign sts_snap_valid = sts.snap_valid;
  assign sts_cnt_step = sts.cnt_step;
  assign sts_cnt_set = sts.cnt_set;
  assign sts_cnt_refused = sts.cnt_refused;
  assign sts_cnt_clamp = sts.cnt_clamp;
  assign sts_evt_refused = sts.evt_refused;
  assign sts_evt_snap = sts.evt_snap;
  assign sts_addend_min = sts.addend_min;
  assign sts_addend_max = sts.addend_max;
  assign sts_evt_servo_taken = sts.evt_servo_taken;
  assign sts_evt_servo_refused = sts.evt_servo_refused;
  assign elapsed_count = elapsed.count;
  assign elapsed_mark_valid = elapsed.mark_valid;
  assign elapsed_mark = elapsed.mark;

  // Cycle watchdog over the whole run
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

endmodule
