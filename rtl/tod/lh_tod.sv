// Time-of-day counter and time bus
//
// The counter adds a clamped rate addend every cycle, plus a slew step that works off a signed amount at no
// more than the slew rate and 1/512 of the addend. The published time is the counter plus a phase
// offset that steps change atomically, and a set reloads the counter. The UTC offset, snapshots and the
// command counters are kept here and reported on the status port, aligned with the bus.
module lh_tod
  import lh_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  tod_cfg_t i_cfg,
    output tod_bus_t o_tod,
    output tod_sts_t o_sts
);

  localparam int SEC_W = 48;
  localparam int NS_W = 32;
  localparam int FRAC_W = 32;
  localparam int ADDEND_W = 40;
  // Addend plus a slew step
  localparam int EFF_W = ADDEND_W + 1;
  localparam int RATE_W = 32;
  // The slew step is held to 1/512 of the addend, so a frame's SOF times never fall behind the byte times
  // inside the frame before (frames up to 10,000 bytes) and stamps of one port stay in order.
  localparam int SLEW_LIMIT_SHIFT = 9;
  localparam int LIMIT_W = ADDEND_W - SLEW_LIMIT_SHIFT;
  localparam int IVAL_W = 64;
  localparam int UTC_W = 16;
  // Slew amount in 2^-32 ns
  localparam int MAG_W = IVAL_W + FRAC_W - SUBNS_W;
  // Stepped flag: a step shows on the bus four cycles after the offset changes, a set two after the load
  localparam int STEP_SHOW_DEPTH = 4;

  // 2.9 ns and 3.1 ns, rounded to 2^-32 ns
  localparam logic [ADDEND_W-1:0] ADDEND_MIN_RESET = 40'h2_E666_6666;
  localparam logic [ADDEND_W-1:0] ADDEND_MAX_RESET = 40'h3_1999_999A;

  // Addend and clamp
  logic        [     ADDEND_W-1:0] addend_req_r;
  logic        [     ADDEND_W-1:0] addend_min_r;
  logic        [     ADDEND_W-1:0] addend_max_r;
  logic                            addend_upd_r;
  logic        [     ADDEND_W-1:0] addend_clamped;
  logic        [     ADDEND_W-1:0] addend_cur_r;
  logic        [     ADDEND_W-1:0] addend_d1_r;
  logic        [      LIMIT_W-1:0] limit_nxt;
  logic        [      LIMIT_W-1:0] limit_r;
  logic        [        CNT_W-1:0] cnt_clamp_r;

  // Slew
  logic signed [       IVAL_W-1:0] slew_amt_r;
  logic                            slew_load_r;
  logic        [       RATE_W-1:0] rate_r;
  logic        [       IVAL_W-1:0] slew_amt_abs;
  logic                            rate_below_limit;
  logic        [          MAG_W:0] mag_less_rate;
  logic        [          MAG_W:0] mag_less_limit;
  logic        [        MAG_W-1:0] mag_r;
  logic                            slew_neg_r;
  logic        [      LIMIT_W-1:0] slew_step_r;
  logic        [        EFF_W-1:0] eff_r;
  logic signed [       IVAL_W-1:0] slew_remain_abs;
  logic signed [       IVAL_W-1:0] slew_remain_r;
  logic                            slew_active_r;

  // Step, set and counter
  logic        [        SEC_W-1:0] off_sec;
  logic        [         NS_W-1:0] off_ns;
  logic        [      SUBNS_W-1:0] off_subns;
  logic                            apply_step;
  logic                            apply_set;
  ts_t                             set_time;
  ts_t                             cnt_time;
  logic        [        CNT_W-1:0] cnt_step;
  logic        [        CNT_W-1:0] cnt_set;
  logic        [        CNT_W-1:0] cnt_refused;
  logic                            evt_refused;

  // Bus, UTC and snapshot
  logic        [STEP_SHOW_DEPTH:1] show_r;
  tod_bus_t                        bus_r;
  logic signed [        UTC_W-1:0] utc_pend_val_r;
  logic        [        SEC_W-1:0] utc_apply_sec_r;
  logic                            utc_pend_r;
  logic signed [        UTC_W-1:0] utc_off_r;
  logic                            utc_apply_now;
  logic        [        SEC_W-1:0] utc_sec_off;
  logic        [        SEC_W-1:0] utc_sec_pend;
  logic        [        SEC_W-1:0] utc_sec_r;
  ts_t                             snap_time_r;
  logic        [              3:0] snap_epoch_r;
  logic        [        SEC_W-1:0] snap_utc_sec_r;
  logic                            snap_valid_r;
  logic                            evt_snap_r;

  // Command capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addend_req_r <= ADDEND_NOMINAL;
      addend_min_r <= ADDEND_MIN_RESET;
      addend_max_r <= ADDEND_MAX_RESET;
      addend_upd_r <= 1'b0;
      slew_amt_r   <= '0;
      slew_load_r  <= 1'b0;
      rate_r       <= '0;
    end else begin
      if (i_cfg.addend_wr) begin
        addend_req_r <= i_cfg.addend;
      end
      if (i_cfg.clamp_wr) begin
        addend_min_r <= i_cfg.addend_min;
        addend_max_r <= i_cfg.addend_max;
      end
      addend_upd_r <= i_cfg.addend_wr || i_cfg.clamp_wr;
      if (i_cfg.slew_wr) begin
        slew_amt_r <= i_cfg.slew_amt;
      end
      slew_load_r <= i_cfg.slew_wr;
      rate_r      <= i_cfg.slew_rate;
    end
  end

  // Clamp, lower bound first
  always_comb begin
    if (addend_req_r < addend_min_r) begin
      addend_clamped = addend_min_r;
    end else if (addend_req_r > addend_max_r) begin
      addend_clamped = addend_max_r;
    end else begin
      addend_clamped = addend_req_r;
    end
  end

  // Largest slew step
  assign limit_nxt = LIMIT_W'(addend_clamped >> SLEW_LIMIT_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addend_cur_r <= ADDEND_NOMINAL;
      limit_r      <= LIMIT_W'(ADDEND_NOMINAL >> SLEW_LIMIT_SHIFT);
      addend_d1_r  <= ADDEND_NOMINAL;
      cnt_clamp_r  <= '0;
    end else begin
      if (addend_upd_r) begin
        addend_cur_r <= addend_clamped;
        limit_r      <= limit_nxt;
      end
      addend_d1_r <= addend_cur_r;
      cnt_clamp_r <= cnt_clamp_r + CNT_W'(addend_upd_r && (addend_clamped != addend_req_r));
    end
  end

  // Slew countdown: the step is the least of the remaining amount, the rate and the limit. Both differences
  // are formed in parallel so the loop holds one subtract and a select. The step never exceeds the limit, so it
  // fits LIMIT_W bits.
  assign slew_amt_abs = slew_amt_r[IVAL_W-1] ? IVAL_W'(-slew_amt_r) : IVAL_W'(slew_amt_r);
  assign rate_below_limit = rate_r <= RATE_W'(limit_r);
  assign mag_less_rate = {1'b0, mag_r} - (MAG_W + 1)'(rate_r);
  assign mag_less_limit = {1'b0, mag_r} - (MAG_W + 1)'(limit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_r       <= '0;
      slew_neg_r  <= 1'b0;
      slew_step_r <= '0;
    end else if (apply_set) begin
      mag_r       <= '0;
      slew_step_r <= '0;
    end else if (slew_load_r) begin
      mag_r       <= {slew_amt_abs, {(FRAC_W - SUBNS_W) {1'b0}}};
      slew_neg_r  <= slew_amt_r[IVAL_W-1];
      slew_step_r <= '0;
    end else if (rate_below_limit) begin
      if (!mag_less_rate[MAG_W]) begin
        mag_r       <= mag_less_rate[MAG_W-1:0];
        slew_step_r <= LIMIT_W'(rate_r);
      end else begin
        mag_r       <= '0;
        slew_step_r <= LIMIT_W'(mag_r);
      end
    end else begin
      if (!mag_less_limit[MAG_W]) begin
        mag_r       <= mag_less_limit[MAG_W-1:0];
        slew_step_r <= limit_r;
      end else begin
        mag_r       <= '0;
        slew_step_r <= LIMIT_W'(mag_r);
      end
    end
  end

  // Increment of the cycle. A set drops the slew step already computed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eff_r <= EFF_W'(ADDEND_NOMINAL);
    end else if (apply_set) begin
      eff_r <= EFF_W'(addend_d1_r);
    end else if (slew_neg_r) begin
      eff_r <= EFF_W'(addend_d1_r) - EFF_W'(slew_step_r);
    end else begin
      eff_r <= EFF_W'(addend_d1_r) + EFF_W'(slew_step_r);
    end
  end

  // Slew status, one cycle behind the countdown
  assign slew_remain_abs = $signed(mag_r[MAG_W-1-:IVAL_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_remain_r <= '0;
      slew_active_r <= 1'b0;
    end else begin
      slew_remain_r <= slew_neg_r ? -slew_remain_abs : slew_remain_abs;
      slew_active_r <= mag_r != '0;
    end
  end

  lh_tod_step u_step (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step_wr    (i_cfg.step_wr),
      .i_step_sec   (i_cfg.step_sec),
      .i_step_ns    (i_cfg.step_ns),
      .i_step_subns (i_cfg.step_subns),
      .i_set_wr     (i_cfg.set_wr),
      .i_set_time   (i_cfg.set_time),
      .i_bus_time   (bus_r.now),
      .o_off_sec    (off_sec),
      .o_off_ns     (off_ns),
      .o_off_subns  (off_subns),
      .o_apply_step (apply_step),
      .o_apply_set  (apply_set),
      .o_set_time   (set_time),
      .o_cnt_step   (cnt_step),
      .o_cnt_set    (cnt_set),
      .o_cnt_refused(cnt_refused),
      .o_evt_refused(evt_refused)
  );

  lh_tod_counter #(
      .ADDEND_W(EFF_W)
  ) u_counter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_addend   (eff_r),
      .i_off_sec  (off_sec),
      .i_off_ns   (off_ns),
      .i_off_subns(off_subns),
      .i_load     (apply_set),
      .i_load_time(set_time),
      .o_time     (cnt_time)
  );

  // Stepped flag, timed to the first bus cycle that shows the command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      show_r <= '0;
    end else begin
      show_r[1] <= apply_step;
      show_r[2] <= show_r[1];
      show_r[3] <= show_r[2] || apply_set;
      show_r[4] <= show_r[3];
    end
  end

  // UTC offset, switched in the first bus cycle at or past the apply second
  assign utc_apply_now = utc_pend_r && !i_cfg.utc_wr && (cnt_time.sec >= utc_apply_sec_r);
  assign utc_sec_off   = cnt_time.sec - SEC_W'(utc_off_r);
  assign utc_sec_pend  = cnt_time.sec - SEC_W'(utc_pend_val_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      utc_pend_val_r  <= '0;
      utc_apply_sec_r <= '0;
      utc_pend_r      <= 1'b0;
      utc_off_r       <= '0;
      utc_sec_r       <= '0;
    end else begin
      if (i_cfg.utc_wr) begin
        utc_pend_val_r  <= i_cfg.utc_pending;
        utc_apply_sec_r <= i_cfg.utc_apply_sec;
        utc_pend_r      <= 1'b1;
      end else if (utc_apply_now) begin
        utc_off_r  <= utc_pend_val_r;
        utc_pend_r <= 1'b0;
      end
      utc_sec_r <= utc_apply_now ? utc_sec_pend : utc_sec_off;
    end
  end

  // Published bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_r <= '0;
    end else begin
      bus_r.now      <= cnt_time;
      bus_r.stepped  <= show_r[STEP_SHOW_DEPTH];
      bus_r.sec_edge <= (cnt_time.sec != bus_r.now.sec) && !show_r[STEP_SHOW_DEPTH];
      bus_r.epoch    <= bus_r.epoch + 4'(show_r[STEP_SHOW_DEPTH]);
    end
  end

  // Snapshot of the bus and UTC seconds of the request cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_time_r    <= '0;
      snap_epoch_r   <= '0;
      snap_utc_sec_r <= '0;
      snap_valid_r   <= 1'b0;
      evt_snap_r     <= 1'b0;
    end else begin
      if (i_cfg.snap_req) begin
        snap_time_r    <= bus_r.now;
        snap_epoch_r   <= bus_r.epoch;
        snap_utc_sec_r <= utc_sec_r;
        snap_valid_r   <= 1'b1;
      end
      evt_snap_r <= i_cfg.snap_req;
    end
  end

  assign o_tod = bus_r;

  always_comb begin
    o_sts              = '0;
    o_sts.addend       = addend_cur_r;
    o_sts.utc_offset   = utc_off_r;
    o_sts.utc_sec      = utc_sec_r;
    o_sts.utc_pending  = utc_pend_r;
    o_sts.slew_active  = slew_active_r;
    o_sts.slew_remain  = slew_remain_r;
    o_sts.snap_time    = snap_time_r;
    o_sts.snap_epoch   = snap_epoch_r;
    o_sts.snap_utc_sec = snap_utc_sec_r;
    o_sts.snap_valid   = snap_valid_r;
    o_sts.cnt_step     = cnt_step;
    o_sts.cnt_set      = cnt_set;
    o_sts.cnt_refused  = cnt_refused;
    o_sts.cnt_clamp    = cnt_clamp_r;
    o_sts.evt_refused  = evt_refused;
    o_sts.evt_snap     = evt_snap_r;
  end

`ifndef SYNTHESIS
  // Time never goes backward except on a commanded step or set
  a_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !o_tod.stepped |-> o_tod.now >= $past(
      o_tod.now
  ));

  a_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tod.now.ns < NS_PER_SEC);

  // A counted rollover moves the seconds by exactly one
  a_sec_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_tod.sec_edge |-> o_tod.now.sec == $past(
      o_tod.now.sec
  ) + 1'b1);

  // The epoch moves only with stepped
  a_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_tod.epoch != $past(
      o_tod.epoch
  ) |-> o_tod.stepped);

  // The slew step stays within the limit of the addend it rides on
  a_slew_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ADDEND_W'(slew_step_r) <= (addend_d1_r >> SLEW_LIMIT_SHIFT));

  // utc_sec follows the bus seconds less the offset in force
  a_utc_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      utc_sec_r == o_tod.now.sec - SEC_W'(utc_off_r));
`endif

endmodule
