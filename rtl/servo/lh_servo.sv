// Clock servo: disciplines lh_tod from the PTP engine's measurements.
// We register each measurement and the bus, decide whether to drop the measurement, and start an update
// on the datapath in lh_servo_core, which commits its results 160 cycles after the measurement. Around it
// sit the handshake of our own steps with the counter, the detection of steps we did not command, the
// holdover timer, the counters and the registered command and status outputs. In peer-to-peer mode each
// link delay sample waits in a one-entry slot until the datapath is idle and then runs into the delay filter.
module lh_servo
  import lh_pkg::*;
  import lh_servo_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input tod_bus_t   i_tod,
    input tod_sts_t   i_tod_sts,
    input servo_cfg_t i_cfg,
    input logic       i_restart,

    input logic      i_meas_valid,
    input ptp_meas_t i_meas,

    input logic         i_p2p,
    input logic         i_link_valid,
    input link_sample_t i_link,

    output servo_cmd_t o_cmd,
    output servo_sts_t o_sts
);

  localparam logic signed [7:0] LOG_INTERVAL_MIN = -8'sd16;
  localparam logic signed [7:0] LOG_INTERVAL_MAX = 8'sd3;

  // Input registers
  logic [3:0] epoch_r;
  logic stepped_r;
  logic [39:0] addend_r;
  logic [39:0] addend_min_r;
  logic [39:0] addend_max_r;
  logic taken_r;
  logic refused_r;
  logic meas_valid_r;
  ptp_meas_t meas_r;
  logic enable_r;
  logic enable_prev_r;
  logic restart_r;
  logic link_valid_r;
  link_sample_t link_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
      stepped_r <= 1'b0;
      addend_r <= ADDEND_NOMINAL;
      taken_r <= 1'b0;
      refused_r <= 1'b0;
      meas_valid_r <= 1'b0;
      restart_r <= 1'b0;
      link_valid_r <= 1'b0;
    end else begin
      epoch_r <= i_tod.epoch;
      stepped_r <= i_tod.stepped;
      addend_r <= i_tod_sts.addend;
      taken_r <= i_tod_sts.evt_servo_taken;
      refused_r <= i_tod_sts.evt_servo_refused;
      meas_valid_r <= i_meas_valid;
      restart_r <= i_restart;
      link_valid_r <= i_link_valid;
    end
  end

  // Reset initializes the servo itself, so an enable that is already set during reset must not look like a
  // rising edge afterwards. Both copies follow the setting while in reset.
  always_ff @(posedge i_clk) begin
    enable_r <= i_cfg.enable;
    enable_prev_r <= !i_rst_n ? i_cfg.enable : enable_r;
  end

  always_ff @(posedge i_clk) begin
    addend_min_r <= i_tod_sts.addend_min;
    addend_max_r <= i_tod_sts.addend_max;
    meas_r <= i_meas;
    link_r <= i_link;
  end

  // Control events
  logic enabled;
  logic init;
  logic step_wait_r;
  logic wait_bus_r;
  logic extern_step;
  logic extern_next;

  // We act on enable and restart one cycle after they change, when own follows enable, so neither input
  // drives deep logic (extern_next below is the one exception)
  assign enabled = enable_r;
  assign init = restart_r || (enable_r && !enable_prev_r);
  assign extern_step = enabled && !init && stepped_r && !(step_wait_r && wait_bus_r);

  // A bus step in an update's commit cycle must win over the update, so here we take the step that
  // extern_step shows next cycle straight from the ports, to hold back the commit. It cannot be our own step
  // because no update runs during a step wait. The counter and the registers drive these ports from flops.
  assign extern_next = i_tod.stepped && i_cfg.enable && enable_r && !i_restart;

  // Delay mechanism in force. We take it in the cycle after the restart pulse, as the servo re-initializes, so
  // the engine may switch its registered mode with the pulse or one cycle later.
  logic p2p_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2p_r <= 1'b0;
    end else if (init) begin
      p2p_r <= i_p2p;
    end
  end

  // Core status
  logic running;
  logic running_update;
  logic commit_due;
  logic commit;
  servo_outcome_e outcome;
  logic clamped;
  logic lock_event;
  ival_t offset;
  logic [39:0] addend;
  freq_t freq_full;
  logic [47:0] step_sec;
  logic [31:0] step_ns;
  logic [15:0] step_subns;
  logic link_run;
  logic link_commit;
  servo_state_e state;
  logic locked;
  logic holdover;
  ival_t last_offset;
  ival_t delay;
  logic delay_valid;
  logic [39:0] freq;
  freq_t fbase;
  freq_t favg;
  freq_t integ;
  logic [31:0] dev;

  // The datapath stays busy for the cycle after a commit, so the next measurement is taken 160 cycles
  // after the last one at the earliest. A restart in the commit cycle ends the run there.
  logic busy;
  logic commit_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_seen_r <= 1'b0;
    end else begin
      commit_seen_r <= commit_due && !init;
    end
  end

  assign busy = running || commit_seen_r;

  // Drop decisions, one cycle after the measurement
  logic check;
  logic drop_epoch;
  logic drop_interval;
  logic drop_busy;
  logic accept;

  assign check = meas_valid_r && enabled && !init;
  assign drop_epoch = check && (meas_r.epoch != epoch_r || step_wait_r);
  assign drop_interval = check && !drop_epoch &&
      (meas_r.log_interval < LOG_INTERVAL_MIN || meas_r.log_interval > LOG_INTERVAL_MAX);
  assign drop_busy = check && !drop_epoch && !drop_interval && busy;
  assign accept = check && !drop_epoch && !drop_interval && !busy;

  // Quiet timer in periods of 1024 cycles. An accepted measurement restarts it at 2, the cycles since the
  // measurement arrived, so holdover falls exactly a whole number of periods after the measurement.
  localparam logic [HOLD_PRESCALE_W-1:0] QUIET_RESTART = HOLD_PRESCALE_W'(2);

  logic [HOLD_PRESCALE_W-1:0] quiet_low_r;
  logic [31:0] quiet_periods_r;
  logic hold_due;
  logic start_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !enabled || init) begin
      quiet_low_r <= '0;
      quiet_periods_r <= '0;
    end else if (accept) begin
      quiet_low_r <= QUIET_RESTART;
      quiet_periods_r <= '0;
    end else begin
      quiet_low_r <= quiet_low_r + HOLD_PRESCALE_W'(1);
      if (quiet_low_r == '1 && quiet_periods_r != '1) begin
        quiet_periods_r <= quiet_periods_r + 32'd1;
      end
    end
  end

  assign hold_due = i_cfg.holdover_timeout != '0 && quiet_periods_r >= i_cfg.holdover_timeout &&
      state inside {SERVO_FREQ, SERVO_DELAY, SERVO_TRACK};
  assign start_hold = enabled && !init && !extern_step && !accept && !busy && hold_due;

  // Link delay samples: one waits, and one is in its run. An update or holdover entry that starts during the
  // run ends it, and its sample waits again unless a newer one has come, which then takes its place.
  logic link_check;
  logic link_arrive;
  logic link_e2e;
  logic link_clear;
  logic link_can_start;
  logic start_link;
  logic link_preempt;
  logic wait_valid_r;
  ival_t wait_delay_r;
  ival_t run_delay_r;

  assign link_check = link_valid_r && enabled && !init;
  assign link_arrive = link_check && p2p_r;
  assign link_e2e = link_check && !p2p_r;
  assign link_clear = init || !enabled;
  assign link_can_start = enabled && !init && wait_valid_r && !running && !link_run;
  assign start_link = link_can_start && !accept && !start_hold;
  assign link_preempt = link_run && !link_commit && (accept || start_hold);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_clear) begin
      wait_valid_r <= 1'b0;
    end else if (link_arrive || link_preempt) begin
      wait_valid_r <= 1'b1;
    end else if (start_link) begin
      wait_valid_r <= 1'b0;
    end
  end

  // The empty slot shadows the run's sample, so an ended run needs only the valid bit, which keeps the late
  // update and holdover starts off the data. The run's copy may load in a cycle in which an update starts
  // instead, and then holds the waiting sample.
  always_ff @(posedge i_clk) begin
    if (link_arrive) begin
      wait_delay_r <= link_r.delay;
    end else if (!wait_valid_r) begin
      wait_delay_r <= run_delay_r;
    end
    if (link_can_start) run_delay_r <= wait_delay_r;
  end

  // Samples not taken: in end-to-end mode, replaced by a newer one, or cleared by a restart or enable low.
  // The count is registered before it reaches the counter, because the holdover start behind a preemption
  // comes late in the cycle.
  logic [2:0] link_drops;
  logic [1:0] link_drops_r;

  assign link_drops = 3'(link_e2e) + 3'(link_arrive && wait_valid_r && !start_link) +
      3'(link_preempt && (wait_valid_r || link_arrive)) + 3'(link_clear && wait_valid_r) +
      3'(link_clear && link_run);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_drops_r <= '0;
    end else begin
      link_drops_r <= link_drops[1:0];
    end
  end

  lh_servo_core u_core (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_addend_min    (addend_min_r),
      .i_addend_max    (addend_max_r),
      .i_init          (init),
      .i_init_addend   (addend_r),
      .i_extern        (extern_step),
      .i_extern_next   (extern_next),
      .i_abandon       (!enabled),
      .i_start_update  (accept),
      .i_meas          (meas_r),
      .i_start_hold    (start_hold),
      .i_p2p           (p2p_r),
      .i_start_link    (link_can_start),
      .i_link_delay    (run_delay_r),
      .o_running       (running),
      .o_running_update(running_update),
      .o_commit_due    (commit_due),
      .o_commit        (commit),
      .o_outcome       (outcome),
      .o_clamped       (clamped),
      .o_lock_event    (lock_event),
      .o_offset        (offset),
      .o_addend        (addend),
      .o_freq_full     (freq_full),
      .o_step_sec      (step_sec),
      .o_step_ns       (step_ns),
      .o_step_subns    (step_subns),
      .o_link_run      (link_run),
      .o_link_commit   (link_commit),
      .o_state         (state),
      .o_locked        (locked),
      .o_holdover      (holdover),
      .o_last_offset   (last_offset),
      .o_delay         (delay),
      .o_delay_valid   (delay_valid),
      .o_freq          (freq),
      .o_fbase         (fbase),
      .o_favg          (favg),
      .o_integ         (integ),
      .o_dev           (dev)
  );

  logic commit_step;
  logic commit_addend;
  logic discard;

  assign commit_step = commit && outcome == OUTCOME_STEP;
  assign commit_addend = commit &&
      outcome inside {OUTCOME_FREQ, OUTCOME_STEP, OUTCOME_TRACK, OUTCOME_HOLD};

  // Update held back by a bus step in its commit cycle. Its measurement is counted with the step, which
  // extern_step shows in the next cycle.
  logic withheld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      withheld_r <= 1'b0;
    end else begin
      withheld_r <= commit_due && running_update && extern_next && !init && !extern_step;
    end
  end

  assign discard = extern_step && (running_update || withheld_r);

  // Our step: wait for the counter's answer, then for the bus to show it. Enable going low ends the wait as
  // a restart does, since the answers are ignored from then on and nothing else could end it. A step
  // committed as enable goes low is not sent and starts no wait.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init || !enabled) begin
      step_wait_r <= 1'b0;
      wait_bus_r  <= 1'b0;
    end else if (commit_step && i_cfg.enable) begin
      step_wait_r <= 1'b1;
      wait_bus_r  <= 1'b0;
    end else if (step_wait_r) begin
      if (!wait_bus_r && refused_r) begin
        step_wait_r <= 1'b0;
      end else if (!wait_bus_r && taken_r) begin
        wait_bus_r <= 1'b1;
      end else if (wait_bus_r && stepped_r) begin
        step_wait_r <= 1'b0;
        wait_bus_r  <= 1'b0;
      end
    end
  end

  logic step_refused;

  assign step_refused = enabled && !init && step_wait_r && !wait_bus_r && refused_r;

  // Counters
  logic [CNT_W-1:0] cnt_update_r;
  logic [CNT_W-1:0] cnt_drop_epoch_r;
  logic [CNT_W-1:0] cnt_drop_interval_r;
  logic [CNT_W-1:0] cnt_drop_busy_r;
  logic [CNT_W-1:0] cnt_freq_skip_r;
  logic [CNT_W-1:0] cnt_outlier_r;
  logic [CNT_W-1:0] cnt_clamp_r;
  logic [CNT_W-1:0] cnt_step_r;
  logic [CNT_W-1:0] cnt_step_refused_r;
  logic [CNT_W-1:0] cnt_extern_step_r;
  logic [CNT_W-1:0] cnt_holdover_r;
  logic [CNT_W-1:0] cnt_link_r;
  logic [CNT_W-1:0] cnt_link_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_update_r <= '0;
      cnt_drop_epoch_r <= '0;
      cnt_drop_interval_r <= '0;
      cnt_drop_busy_r <= '0;
      cnt_freq_skip_r <= '0;
      cnt_outlier_r <= '0;
      cnt_clamp_r <= '0;
      cnt_step_r <= '0;
      cnt_step_refused_r <= '0;
      cnt_extern_step_r <= '0;
      cnt_holdover_r <= '0;
      cnt_link_r <= '0;
      cnt_link_drop_r <= '0;
    end else begin
      // Increments as enables, so the late commit decision only selects a sum made from the counter alone
      if (commit && outcome != OUTCOME_HOLD) cnt_update_r <= cnt_update_r + 1'b1;
      if (drop_epoch && discard) begin
        cnt_drop_epoch_r <= cnt_drop_epoch_r + CNT_W'(2'd2);
      end else if (drop_epoch || discard) begin
        cnt_drop_epoch_r <= cnt_drop_epoch_r + 1'b1;
      end
      if (drop_interval) cnt_drop_interval_r <= cnt_drop_interval_r + 1'b1;
      if (drop_busy) cnt_drop_busy_r <= cnt_drop_busy_r + 1'b1;
      if (commit && outcome == OUTCOME_SKIP) cnt_freq_skip_r <= cnt_freq_skip_r + 1'b1;
      if (commit && outcome == OUTCOME_OUTLIER) cnt_outlier_r <= cnt_outlier_r + 1'b1;
      if (commit && outcome == OUTCOME_TRACK && clamped) cnt_clamp_r <= cnt_clamp_r + 1'b1;
      if (commit_step) cnt_step_r <= cnt_step_r + 1'b1;
      if (step_refused) cnt_step_refused_r <= cnt_step_refused_r + 1'b1;
      if (extern_step) cnt_extern_step_r <= cnt_extern_step_r + 1'b1;
      if (commit && outcome == OUTCOME_HOLD) cnt_holdover_r <= cnt_holdover_r + 1'b1;
      if (link_commit) cnt_link_r <= cnt_link_r + 1'b1;
      if (link_drops_r != '0) cnt_link_drop_r <= cnt_link_drop_r + CNT_W'(link_drops_r);
    end
  end

  // Commands and events
  servo_cmd_t cmd_r;
  logic evt_holdover_r;
  logic evt_step_r;
  logic evt_lock_r;
  logic upd_valid_r;
  ival_t upd_offset_r;
  freq_t upd_freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r.own <= 1'b0;
      cmd_r.addend_wr <= 1'b0;
      cmd_r.step_wr <= 1'b0;
      evt_holdover_r <= 1'b0;
      evt_step_r <= 1'b0;
      evt_lock_r <= 1'b0;
      upd_valid_r <= 1'b0;
    end else begin
      cmd_r.own <= i_cfg.enable;
      cmd_r.addend_wr <= commit_addend && i_cfg.enable;
      cmd_r.step_wr <= commit_step && i_cfg.enable;
      evt_holdover_r <= commit && outcome == OUTCOME_HOLD;
      evt_step_r <= commit_step;
      evt_lock_r <= commit && lock_event;
      upd_valid_r <= commit && outcome == OUTCOME_TRACK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r.addend <= ADDEND_NOMINAL;
      cmd_r.step_sec <= '0;
      cmd_r.step_ns <= '0;
      cmd_r.step_subns <= '0;
      upd_offset_r <= '0;
      upd_freq_r <= '0;
    end else begin
      if (commit_addend && i_cfg.enable) begin
        cmd_r.addend <= addend;
      end
      if (commit_step && i_cfg.enable) begin
        cmd_r.step_sec <= step_sec;
        cmd_r.step_ns <= step_ns;
        cmd_r.step_subns <= step_subns;
      end
      if (commit && outcome == OUTCOME_TRACK) begin
        upd_offset_r <= offset;
        upd_freq_r   <= freq_full;
      end
    end
  end

  assign o_cmd = cmd_r;

  always_comb begin
    o_sts.state = state;
    o_sts.locked = locked;
    o_sts.holdover = holdover;
    o_sts.step_wait = step_wait_r;
    o_sts.last_offset = last_offset;
    o_sts.delay = delay;
    o_sts.delay_valid = delay_valid;
    o_sts.freq = freq;
    o_sts.fbase = fbase;
    o_sts.favg = favg;
    o_sts.integ = integ;
    o_sts.dev = dev;
    o_sts.cnt_update = cnt_update_r;
    o_sts.cnt_drop_epoch = cnt_drop_epoch_r;
    o_sts.cnt_drop_interval = cnt_drop_interval_r;
    o_sts.cnt_drop_busy = cnt_drop_busy_r;
    o_sts.cnt_freq_skip = cnt_freq_skip_r;
    o_sts.cnt_outlier = cnt_outlier_r;
    o_sts.cnt_clamp = cnt_clamp_r;
    o_sts.cnt_step = cnt_step_r;
    o_sts.cnt_step_refused = cnt_step_refused_r;
    o_sts.cnt_extern_step = cnt_extern_step_r;
    o_sts.cnt_holdover = cnt_holdover_r;
    o_sts.link_wait = p2p_r && !delay_valid;
    o_sts.cnt_link = cnt_link_r;
    o_sts.cnt_link_drop = cnt_link_drop_r;
    o_sts.evt_holdover = evt_holdover_r;
    o_sts.evt_step = evt_step_r;
    o_sts.evt_lock = evt_lock_r;
    o_sts.upd_valid = upd_valid_r;
    o_sts.upd_offset = upd_offset_r;
    o_sts.upd_freq = upd_freq_r;
  end

  // Bus time and counter status fields the servo has no use for
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_inputs = ^{i_tod.now, i_tod.sec_edge, i_tod_sts, link_r.seq_id};

`ifndef SYNTHESIS
  a_cmd_pulses_single :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (cmd_r.addend_wr || cmd_r.step_wr) |=> !(cmd_r.addend_wr || cmd_r.step_wr));

  a_cmd_only_owned :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (cmd_r.addend_wr || cmd_r.step_wr) |-> cmd_r.own);

  // No command while our last step is outstanding
  a_no_cmd_in_step_wait :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) step_wait_r |-> !commit);

  // An update that nothing abandons commits exactly at its fixed latency
  a_update_latency :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && accept ##1 (enabled && !init && !extern_step)[*(SERVO_LATENCY - 3)]
      ##1 (enabled && !init && !extern_step && !extern_next) |-> commit);

  a_accept_exclusive :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(
      {accept, drop_epoch, drop_interval, drop_busy}
  ));

  // Bus step in the commit cycle
  a_step_before_commit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      extern_next |-> !(commit && outcome != OUTCOME_HOLD));

  a_withheld_counted :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) withheld_r |-> extern_step && discard);

  a_no_update_in_wait :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) running_update |-> !step_wait_r);

  // Step wait only for a step that went out, and never while disabled
  a_wait_for_sent_step :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $rose(step_wait_r) |-> cmd_r.step_wr);

  a_sent_step_waits :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) cmd_r.step_wr |-> step_wait_r);

  a_no_wait_disabled :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !enabled |=> !step_wait_r);

  // The mode changes only as the servo re-initializes, and end-to-end mode runs no link sample
  a_mode_at_init :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !init |=> $stable(p2p_r));

  a_link_only_p2p :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (wait_valid_r || link_run) |-> p2p_r);

  // Every sample seen is taken, waits, runs or is counted: at most two leave in one cycle
  a_link_drops_bounded :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) link_drops <= 3'd2);
`endif

endmodule
