// Time-of-day counter and time bus
//
// The counter adds a clamped rate addend every cycle, plus a slew step that works off a signed amount at no
// more than the slew rate and 1/512 of the addend. The published time is the counter plus a phase
// offset that steps change atomically, and a set reloads the counter. The UTC offset, snapshots and the
// command counters are kept here and reported on the status port, aligned with the bus. While the servo
// owns the counter its addend writes replace the register's, and its steps share the register step path.
module lh_tod
  import lh_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  tod_cfg_t   i_cfg,
    input  servo_cmd_t i_servo,
    output tod_bus_t   o_tod,
    output elapsed_t   o_elapsed,
    output tod_sts_t   o_sts
);

  localparam int SEC_W = 48;
  localparam int NS_W = 32;
  localparam int FRAC_W = 32;
  localparam int ADDEND_W = 40;
  // Addend plus a slew step, added as a frac half and an ns part
  localparam int EFF_W = ADDEND_W + 1;
  localparam int EFF_NS_W = EFF_W - FRAC_W;
  localparam int RATE_W = 32;
  // The increment's frac half is added in two halves, the upper one for either carry
  localparam int FRAC_HALF_W = FRAC_W / 2;
  // The slew step is held to 1/512 of the addend, so a frame's SOF times never fall behind the byte times
  // inside the frame before (frames up to 10,000 bytes) and stamps of one port stay in order.
  localparam int SLEW_LIMIT_SHIFT = 9;
  localparam int LIMIT_W = ADDEND_W - SLEW_LIMIT_SHIFT;
  localparam int IVAL_W = 64;
  localparam int UTC_W = 16;
  // Slew amount in 2^-32 ns, counted down in a low half as wide as the rate and a high half
  localparam int MAG_W = IVAL_W + FRAC_W - SUBNS_W;
  localparam int MAG_HI_W = MAG_W - RATE_W;
  localparam int MAG_QUARTER_W = MAG_HI_W / 2;
  // Seconds halves of the UTC subtract
  localparam int HALF_W = SEC_W / 2;
  // Stepped flag: a step shows on the bus four cycles after the offset changes, a set two after the load
  localparam int STEP_SHOW_DEPTH = 4;
  // Byte chunks of the 64-bit negates
  localparam int NEG_CHUNK_W = 8;
  localparam int NEG_CHUNKS = IVAL_W / NEG_CHUNK_W;

  // 2.9 ns and 3.1 ns, rounded to 2^-32 ns
  localparam logic [ADDEND_W-1:0] ADDEND_MIN_RESET = 40'h2_E666_6666;
  localparam logic [ADDEND_W-1:0] ADDEND_MAX_RESET = 40'h3_1999_999A;

  // Addend and clamp
  logic                            srv_addend_wr;
  logic                            reg_addend_wr;
  logic                            addend_refused;
  logic                            srv_step_wr;
  logic        [     ADDEND_W-1:0] addend_req_r;
  logic        [     ADDEND_W-1:0] addend_min_r;
  logic        [     ADDEND_W-1:0] addend_max_r;
  logic                            addend_upd_r;
  logic        [     ADDEND_W-1:0] addend_clamped;
  logic                            req_below_min;
  logic                            req_above_max;
  logic        [     ADDEND_W-1:0] addend_cur_r;
  logic        [     ADDEND_W-1:0] addend_d1_r;
  logic        [     EFF_NS_W-1:0] addend_ns_up_r;
  logic        [     EFF_NS_W-1:0] addend_ns_down_r;
  logic        [      LIMIT_W-1:0] limit_clamped;
  logic        [      LIMIT_W-1:0] limit_r;
  logic        [        CNT_W-1:0] cnt_clamp_r;

  // Slew
  logic signed [       IVAL_W-1:0] slew_amt_r;
  logic        [   NEG_CHUNKS-1:0] slew_amt_carry_r;
  logic                            slew_load_r;
  logic        [       IVAL_W-1:0] slew_amt_neg;
  logic        [       IVAL_W-1:0] slew_amt_abs;
  logic        [      LIMIT_W-1:0] limit_nxt;
  logic                            rate_above_limit;
  logic        [       RATE_W-1:0] step_amount_nxt;
  logic        [       RATE_W-1:0] step_amount_r;
  logic        [       RATE_W-1:0] mag_lo;
  logic        [     MAG_HI_W-1:0] mag_hi;
  logic                            mag_hi_zero;
  logic                            mag_lo_borrow;
  logic                            mag_exhausted;
  logic        [       RATE_W-1:0] mag_lo_less_step;
  logic        [     MAG_HI_W-1:0] mag_hi_less_one;
  logic        [        MAG_W-1:0] mag_r;
  logic                            slew_neg_r;
  logic                            slew_neg_nxt;
  logic        [       FRAC_W-1:0] slew_step_nxt;
  logic        [       FRAC_W-1:0] slew_term_r;
  logic        [    FRAC_HALF_W:0] eff_frac_lo;
  logic        [    FRAC_HALF_W:0] eff_frac_hi;
  logic        [    FRAC_HALF_W:0] eff_frac_hi_carry;
  logic        [       FRAC_W-1:0] eff_frac;
  logic                            eff_frac_carry;
  logic        [     EFF_NS_W-1:0] addend_ns;
  logic        [        EFF_W-1:0] eff_r;
  logic signed [       IVAL_W-1:0] slew_remain_abs;
  logic        [       IVAL_W-1:0] slew_remain_neg;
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
  logic                            evt_servo_taken;
  logic                            evt_servo_refused;

  // Bus, UTC and snapshot
  logic        [STEP_SHOW_DEPTH:1] show_r;
  tod_bus_t                        bus_r;
  logic signed [        UTC_W-1:0] utc_pend_val_r;
  logic        [        SEC_W-1:0] utc_apply_sec_r;
  logic                            utc_pend_r;
  logic signed [        UTC_W-1:0] utc_off_r;
  logic                            utc_apply_now;
  logic                            before_apply_sec;
  logic        [       HALF_W-1:0] sec_hi_up;
  logic        [       HALF_W-1:0] sec_hi_down;
  logic        [        SEC_W-1:0] utc_sec_off;
  logic        [        SEC_W-1:0] utc_sec_pend;
  logic        [        SEC_W-1:0] utc_sec_r;
  ts_t                             snap_time_r;
  logic        [              3:0] snap_epoch_r;
  logic        [        SEC_W-1:0] snap_utc_sec_r;
  logic                            snap_valid_r;
  logic                            evt_snap_r;

  // Two's complement of a 64-bit value. Synthesis builds a plain negate as one carry ripple through all 64
  // bits, which does not fit in the cycle, so the carry skips across bytes and only ripples inside a byte.
  // A byte takes the carry when every byte below it is zero.
  function automatic logic [NEG_CHUNKS-1:0] byte_carries(input logic [IVAL_W-1:0] value);
    logic [NEG_CHUNKS-1:0] chunk_zero;
    logic [NEG_CHUNKS-1:0] carries;
    for (int chunk = 0; chunk < NEG_CHUNKS; chunk++) begin
      chunk_zero[chunk] = value[chunk*NEG_CHUNK_W+:NEG_CHUNK_W] == '0;
    end
    for (int chunk = 0; chunk < NEG_CHUNKS; chunk++) begin
      carries[chunk] = (chunk_zero & NEG_CHUNKS'((1 << chunk) - 1)) == NEG_CHUNKS'((1 << chunk) - 1);
    end
    return carries;
  endfunction

  function automatic logic [IVAL_W-1:0] negate_bytes(input logic [IVAL_W-1:0] value,
                                                     input logic [NEG_CHUNKS-1:0] carries);
    logic [IVAL_W-1:0] result;
    for (int chunk = 0; chunk < NEG_CHUNKS; chunk++) begin
      result[chunk*NEG_CHUNK_W+:NEG_CHUNK_W] = ~value[chunk*NEG_CHUNK_W+:NEG_CHUNK_W] +
          NEG_CHUNK_W'(carries[chunk]);
    end
    return result;
  endfunction

  // Command capture. The servo's commands count only while it owns the counter, and then the register
  // addend write is refused.
  assign srv_addend_wr  = i_servo.own && i_servo.addend_wr;
  assign reg_addend_wr  = !i_servo.own && i_cfg.addend_wr;
  assign addend_refused = i_servo.own && i_cfg.addend_wr;
  assign srv_step_wr    = i_servo.own && i_servo.step_wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addend_req_r     <= ADDEND_NOMINAL;
      addend_min_r     <= ADDEND_MIN_RESET;
      addend_max_r     <= ADDEND_MAX_RESET;
      addend_upd_r     <= 1'b0;
      slew_amt_r       <= '0;
      slew_amt_carry_r <= '1;
      slew_load_r      <= 1'b0;
    end else begin
      if (srv_addend_wr) begin
        addend_req_r <= i_servo.addend;
      end else if (reg_addend_wr) begin
        addend_req_r <= i_cfg.addend;
      end
      if (i_cfg.clamp_wr) begin
        addend_min_r <= i_cfg.addend_min;
        addend_max_r <= i_cfg.addend_max;
      end
      addend_upd_r <= srv_addend_wr || reg_addend_wr || i_cfg.clamp_wr;
      if (i_cfg.slew_wr) begin
        slew_amt_r       <= i_cfg.slew_amt;
        slew_amt_carry_r <= byte_carries(i_cfg.slew_amt);
      end
      slew_load_r <= i_cfg.slew_wr;
    end
  end

  // Clamp, lower bound first
  lh_tod_less #(
      .WIDTH(ADDEND_W)
  ) u_below_min (
      .i_a   (addend_req_r),
      .i_b   (addend_min_r),
      .o_less(req_below_min)
  );

  lh_tod_less #(
      .WIDTH(ADDEND_W)
  ) u_above_max (
      .i_a   (addend_max_r),
      .i_b   (addend_req_r),
      .o_less(req_above_max)
  );

  always_comb begin
    if (req_below_min) begin
      addend_clamped = addend_min_r;
    end else if (req_above_max) begin
      addend_clamped = addend_max_r;
    end else begin
      addend_clamped = addend_req_r;
    end
  end

  // Largest slew step
  assign limit_clamped = LIMIT_W'(addend_clamped >> SLEW_LIMIT_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addend_cur_r     <= ADDEND_NOMINAL;
      limit_r          <= LIMIT_W'(ADDEND_NOMINAL >> SLEW_LIMIT_SHIFT);
      addend_d1_r      <= ADDEND_NOMINAL;
      addend_ns_up_r   <= EFF_NS_W'(ADDEND_NOMINAL[ADDEND_W-1:FRAC_W]) + 1'b1;
      addend_ns_down_r <= EFF_NS_W'(ADDEND_NOMINAL[ADDEND_W-1:FRAC_W]) - 1'b1;
      cnt_clamp_r      <= '0;
    end else begin
      if (addend_upd_r) begin
        addend_cur_r <= addend_clamped;
        limit_r      <= limit_clamped;
      end
      addend_d1_r      <= addend_cur_r;
      addend_ns_up_r   <= EFF_NS_W'(addend_cur_r[ADDEND_W-1:FRAC_W]) + 1'b1;
      addend_ns_down_r <= EFF_NS_W'(addend_cur_r[ADDEND_W-1:FRAC_W]) - 1'b1;
      if (addend_upd_r && (req_below_min || req_above_max)) begin
        cnt_clamp_r <= cnt_clamp_r + 1'b1;
      end
    end
  end

  // Slew countdown: the step is the least of the remaining amount, the rate and the limit. The lesser of
  // the rate and the limit is registered, from the rate of this cycle and the limit about to be in use, so
  // the subtract and the compare that ends the slew start from registers. The high half only ever loses
  // one, formed in quarters. The step never exceeds the limit, so it fits LIMIT_W bits.
  assign slew_amt_neg = negate_bytes(slew_amt_r, slew_amt_carry_r);
  assign slew_amt_abs = slew_amt_r[IVAL_W-1] ? slew_amt_neg : IVAL_W'(slew_amt_r);
  assign limit_nxt = addend_upd_r ? limit_clamped : limit_r;

  lh_tod_less #(
      .WIDTH(RATE_W)
  ) u_rate_above_limit (
      .i_a   (RATE_W'(limit_nxt)),
      .i_b   (i_cfg.slew_rate),
      .o_less(rate_above_limit)
  );

  assign step_amount_nxt = rate_above_limit ? RATE_W'(limit_nxt) : i_cfg.slew_rate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_amount_r <= '0;
    end else begin
      step_amount_r <= step_amount_nxt;
    end
  end

  assign mag_lo = mag_r[RATE_W-1:0];
  assign mag_hi = mag_r[MAG_W-1:RATE_W];
  assign mag_hi_zero = mag_hi == '0;
  assign mag_lo_less_step = mag_lo - step_amount_r;
  assign mag_hi_less_one[MAG_QUARTER_W-1:0] = mag_hi[MAG_QUARTER_W-1:0] - 1'b1;
  assign mag_hi_less_one[MAG_HI_W-1:MAG_QUARTER_W] = mag_hi[MAG_HI_W-1:MAG_QUARTER_W] -
      (MAG_HI_W - MAG_QUARTER_W)'(mag_hi[MAG_QUARTER_W-1:0] == '0);

  lh_tod_less #(
      .WIDTH(RATE_W)
  ) u_below_step (
      .i_a   (mag_lo),
      .i_b   (step_amount_r),
      .o_less(mag_lo_borrow)
  );

  assign mag_exhausted = mag_hi_zero && mag_lo_borrow;

  // The step is kept as the term that the increment adds: inverted while the slew is negative, so that the
  // add with the sign as carry in takes it off.
  always_comb begin
    slew_neg_nxt = slew_neg_r;
    if (apply_set) begin
      slew_step_nxt = '0;
    end else if (slew_load_r) begin
      slew_neg_nxt  = slew_amt_r[IVAL_W-1];
      slew_step_nxt = '0;
    end else if (mag_exhausted) begin
      slew_step_nxt = FRAC_W'(mag_lo[LIMIT_W-1:0]);
    end else begin
      slew_step_nxt = FRAC_W'(step_amount_r[LIMIT_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_r       <= '0;
      slew_neg_r  <= 1'b0;
      slew_term_r <= '0;
    end else begin
      slew_neg_r  <= slew_neg_nxt;
      slew_term_r <= slew_neg_nxt ? ~slew_step_nxt : slew_step_nxt;
      if (apply_set) begin
        mag_r <= '0;
      end else if (slew_load_r) begin
        mag_r <= {slew_amt_abs, {(FRAC_W - SUBNS_W) {1'b0}}};
      end else if (mag_exhausted) begin
        mag_r <= '0;
      end else begin
        mag_r[MAG_W-1:RATE_W] <= mag_lo_borrow ? mag_hi_less_one : mag_hi;
        mag_r[RATE_W-1:0]     <= mag_lo_less_step;
      end
    end
  end

  // Increment of the cycle. The step only reaches the frac half, so the ns part takes the addend's ns, one
  // up or one down, from registers. The frac half is a carry select: the upper half is summed for both
  // carries out of the lower one. A set drops the slew step already computed.
  assign addend_ns = EFF_NS_W'(addend_d1_r[ADDEND_W-1:FRAC_W]);
  assign eff_frac_lo = {1'b0, addend_d1_r[FRAC_HALF_W-1:0]} + {1'b0, slew_term_r[FRAC_HALF_W-1:0]} +
      (FRAC_HALF_W + 1)'(slew_neg_r);
  assign eff_frac_hi = {1'b0, addend_d1_r[FRAC_W-1:FRAC_HALF_W]} + {1'b0, slew_term_r[FRAC_W-1:FRAC_HALF_W]};
  assign eff_frac_hi_carry = {1'b0, addend_d1_r[FRAC_W-1:FRAC_HALF_W]} +
      {1'b0, slew_term_r[FRAC_W-1:FRAC_HALF_W]} + (FRAC_HALF_W + 1)'(1);
  assign eff_frac[FRAC_HALF_W-1:0] = eff_frac_lo[FRAC_HALF_W-1:0];
  assign {eff_frac_carry, eff_frac[FRAC_W-1:FRAC_HALF_W]} = eff_frac_lo[FRAC_HALF_W] ? eff_frac_hi_carry :
      eff_frac_hi;

  // A carry out means an overflow while the slew is positive, and no borrow while it is negative
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eff_r <= EFF_W'(ADDEND_NOMINAL);
    end else if (apply_set) begin
      eff_r <= EFF_W'(addend_d1_r);
    end else if (slew_neg_r) begin
      eff_r <= {eff_frac_carry ? addend_ns : addend_ns_down_r, eff_frac};
    end else begin
      eff_r <= {eff_frac_carry ? addend_ns_up_r : addend_ns, eff_frac};
    end
  end

  // Slew status, one cycle behind the countdown
  assign slew_remain_abs = $signed(mag_r[MAG_W-1-:IVAL_W]);
  assign slew_remain_neg = negate_bytes(slew_remain_abs, byte_carries(slew_remain_abs));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_remain_r <= '0;
      slew_active_r <= 1'b0;
    end else begin
      slew_remain_r <= slew_neg_r ? slew_remain_neg : slew_remain_abs;
      slew_active_r <= mag_r != '0;
    end
  end

  lh_tod_step u_step (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_step_wr          (i_cfg.step_wr),
      .i_step_sec         (i_cfg.step_sec),
      .i_step_ns          (i_cfg.step_ns),
      .i_step_subns       (i_cfg.step_subns),
      .i_set_wr           (i_cfg.set_wr),
      .i_set_time         (i_cfg.set_time),
      .i_srv_step_wr      (srv_step_wr),
      .i_srv_step_sec     (i_servo.step_sec),
      .i_srv_step_ns      (i_servo.step_ns),
      .i_srv_step_subns   (i_servo.step_subns),
      .i_addend_refused   (addend_refused),
      .i_bus_time         (bus_r.now),
      .o_off_sec          (off_sec),
      .o_off_ns           (off_ns),
      .o_off_subns        (off_subns),
      .o_apply_step       (apply_step),
      .o_apply_set        (apply_set),
      .o_set_time         (set_time),
      .o_cnt_step         (cnt_step),
      .o_cnt_set          (cnt_set),
      .o_cnt_refused      (cnt_refused),
      .o_evt_refused      (evt_refused),
      .o_evt_servo_taken  (evt_servo_taken),
      .o_evt_servo_refused(evt_servo_refused)
  );

  lh_tod_counter #(
      .ADDEND_W(EFF_W)
  ) u_counter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addend     (eff_r),
      .i_off_sec    (off_sec),
      .i_off_ns     (off_ns),
      .i_off_subns  (off_subns),
      .i_load       (apply_set),
      .i_load_time  (set_time),
      .o_time       (cnt_time),
      .o_sec_hi_up  (sec_hi_up),
      .o_sec_hi_down(sec_hi_down)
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

  // Seconds less a UTC offset. The low half is subtracted, and the high half, which can only move by one,
  // is picked from copies that the counter keeps one up and one down.
  function automatic logic [SEC_W-1:0] sec_less_offset(
      input logic [SEC_W-1:0] sec, input logic [HALF_W-1:0] hi_up, input logic [HALF_W-1:0] hi_down,
      input logic signed [UTC_W-1:0] offset);
    logic [  HALF_W:0] low;
    logic [HALF_W-1:0] high;
    low = {1'b0, sec[HALF_W-1:0]} - {1'b0, HALF_W'(offset)};
    if (offset[UTC_W-1] && !low[HALF_W]) begin
      high = hi_up;
    end else if (!offset[UTC_W-1] && low[HALF_W]) begin
      high = hi_down;
    end else begin
      high = sec[SEC_W-1:HALF_W];
    end
    return {high, low[HALF_W-1:0]};
  endfunction

  // UTC offset, switched in the first bus cycle at or past the apply second
  lh_tod_less #(
      .WIDTH(SEC_W)
  ) u_before_apply (
      .i_a   (cnt_time.sec),
      .i_b   (utc_apply_sec_r),
      .o_less(before_apply_sec)
  );

  assign utc_apply_now = utc_pend_r && !i_cfg.utc_wr && !before_apply_sec;
  assign utc_sec_off   = sec_less_offset(cnt_time.sec, sec_hi_up, sec_hi_down, utc_off_r);
  assign utc_sec_pend  = sec_less_offset(cnt_time.sec, sec_hi_up, sec_hi_down, utc_pend_val_r);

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

  // Step-free count, marked where the bus shows a step or set
  lh_tod_elapsed #(
      .ADDEND_W(ADDEND_W)
  ) u_elapsed (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_addend (addend_d1_r),
      .i_show   (show_r[STEP_SHOW_DEPTH]),
      .o_elapsed(o_elapsed)
  );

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
    o_sts                   = '0;
    o_sts.addend            = addend_cur_r;
    o_sts.utc_offset        = utc_off_r;
    o_sts.utc_sec           = utc_sec_r;
    o_sts.utc_pending       = utc_pend_r;
    o_sts.slew_active       = slew_active_r;
    o_sts.slew_remain       = slew_remain_r;
    o_sts.snap_time         = snap_time_r;
    o_sts.snap_epoch        = snap_epoch_r;
    o_sts.snap_utc_sec      = snap_utc_sec_r;
    o_sts.snap_valid        = snap_valid_r;
    o_sts.cnt_step          = cnt_step;
    o_sts.cnt_set           = cnt_set;
    o_sts.cnt_refused       = cnt_refused;
    o_sts.cnt_clamp         = cnt_clamp_r;
    o_sts.evt_refused       = evt_refused;
    o_sts.evt_snap          = evt_snap_r;
    o_sts.addend_min        = addend_min_r;
    o_sts.addend_max        = addend_max_r;
    o_sts.evt_servo_taken   = evt_servo_taken;
    o_sts.evt_servo_refused = evt_servo_refused;
  end

`ifndef SYNTHESIS
  // Time never goes backward except on a commanded step or set, or where the seconds wrap at 2^48
  a_monotonic :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !o_tod.stepped && !(o_tod.sec_edge && o_tod.now.sec == '0) |-> o_tod.now >= $past(
      o_tod.now
  ));

  a_ns_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_tod.now.ns < NS_PER_SEC);

  // A counted rollover moves the seconds by exactly one
  a_sec_edge :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && o_tod.sec_edge |-> o_tod.now.sec == $past(
      o_tod.now.sec
  ) + 1'b1);

  // The epoch moves only with stepped
  a_epoch :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && o_tod.epoch != $past(
      o_tod.epoch
  ) |-> o_tod.stepped);

  // The slew step stays within the limit of the addend it rides on
  logic [FRAC_W-1:0] slew_step_seen;
  assign slew_step_seen = slew_neg_r ? ~slew_term_r : slew_term_r;

  a_slew_limit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      ADDEND_W'(slew_step_seen) <= (addend_d1_r >> SLEW_LIMIT_SHIFT));

  // The registered lesser of rate and limit matches the rate of the cycle before and the limit in use
  a_rate_choice :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) |-> step_amount_r == (($past(
      i_cfg.slew_rate
  ) > RATE_W'(limit_r)) ? RATE_W'(limit_r) : $past(
      i_cfg.slew_rate
  )));

  // utc_sec follows the bus seconds less the offset in force
  a_utc_aligned :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      utc_sec_r == o_tod.now.sec - SEC_W'(utc_off_r));

  // The elapsed count is marked in the cycle the bus shows a new epoch
  a_elapsed_mark :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_tod.stepped |->
      o_elapsed.mark_valid && o_elapsed.mark == o_elapsed.count);
`endif

endmodule
