// Proof checker of lh_tod: forward time, the slew bound, whole snapshots and the step-free elapsed count
module lh_tod_fv (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input lh_pkg::tod_cfg_t        i_cfg,
    input lh_pkg::tod_bus_t        o_tod,
    input lh_pkg::elapsed_t        o_elapsed,
    input lh_pkg::tod_sts_t        o_sts,
    input logic                    apply_step,
    input logic                    apply_set,
    input logic             [40:0] eff_r,
    input logic             [39:0] addend_d1_r,
    input logic             [39:0] addend_cur_r,
    input logic             [30:0] limit_r,
    input logic             [31:0] step_amount_r,
    input logic                    slew_neg_r,
    input logic             [31:0] slew_term_r,
    input logic             [ 8:0] addend_ns_up_r,
    input logic             [ 8:0] addend_ns_down_r,
    input logic             [31:0] off_ns,
    input logic             [31:0] acc_ns_r,
    input logic             [31:0] pub_ns_r,
    input logic             [31:0] off_ns_d1_r,
    input logic             [33:0] add_ns_less_r,
    input logic             [ 8:0] add_ns_r,
    input logic             [33:0] off_ns_less_d1_r,
    input logic             [31:0] elapsed_frac_r,
    input logic                    elapsed_frac_carry_r,
    input logic             [ 7:0] elapsed_add_ns_r,
    input logic             [31:0] elapsed_low_r,
    input logic                    elapsed_low_carry_r,
    input logic             [31:0] elapsed_low_d1_r,
    input logic             [31:0] elapsed_high_r
);

  import lh_pkg::*;

  localparam int SLEW_LIMIT_SHIFT = 9;

  logic started_r = 1'b0;
  logic checking;
  logic bus_valid_r;
  ts_t now_prev_r;
  logic sec_wrap;
  logic [4:0] step_shift_r;
  logic [2:0] set_shift_r;
  logic [39:0] addend_prev_r;
  logic set_prev_r;
  logic [40:0] slew_diff;
  logic [31:0] slew_step;
  logic snap_seen_r;
  ts_t snap_time_r;
  logic [3:0] snap_epoch_r;
  logic [47:0] snap_utc_sec_r;
  logic [95:0] elapsed_ref_r;
  logic [95:0] elapsed_ref_d1_r;
  logic [95:0] elapsed_ref_d2_r;
  logic [95:0] elapsed_ref_d3_r;
  logic marked_r;
  logic [63:0] mark_prev_r;

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  assign checking = started_r && i_rst_n;

  // Bus of the cycle before, and the accepted commands on their way to the bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_valid_r  <= 1'b0;
      step_shift_r <= '0;
      set_shift_r  <= '0;
    end else begin
      bus_valid_r  <= 1'b1;
      step_shift_r <= {step_shift_r[3:0], apply_step};
      set_shift_r  <= {set_shift_r[1:0], apply_set};
    end
    now_prev_r <= o_tod.now;
  end

  assign sec_wrap = o_tod.sec_edge && o_tod.now.sec == '0;

  // Addend that the increment rides on
  always_ff @(posedge i_clk) begin
    addend_prev_r <= addend_d1_r;
    set_prev_r <= i_rst_n && apply_set;
  end

  assign slew_diff = (eff_r >= {1'b0, addend_prev_r}) ? eff_r - {1'b0, addend_prev_r} :
      {1'b0, addend_prev_r} - eff_r;

  assign slew_step = slew_neg_r ? ~slew_term_r : slew_term_r;

  // Bus words of the snapshot cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_seen_r <= 1'b0;
    end else if (i_cfg.snap_req) begin
      snap_seen_r <= 1'b1;
      snap_time_r <= o_tod.now;
      snap_epoch_r <= o_tod.epoch;
      snap_utc_sec_r <= o_sts.utc_sec;
    end
  end

  // Elapsed time in 2^-32 ns from the addend alone, and the cycles the count lags it by
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_ref_r    <= '0;
      elapsed_ref_d1_r <= '0;
      elapsed_ref_d2_r <= '0;
      elapsed_ref_d3_r <= '0;
      marked_r         <= 1'b0;
    end else begin
      elapsed_ref_r    <= elapsed_ref_r + 96'(addend_d1_r);
      elapsed_ref_d1_r <= elapsed_ref_r;
      elapsed_ref_d2_r <= elapsed_ref_d1_r;
      elapsed_ref_d3_r <= elapsed_ref_d2_r;
      marked_r         <= marked_r || o_tod.stepped;
    end
    mark_prev_r <= o_elapsed.mark;
  end

  always_comb begin
    if (checking) begin
      // Time goes forward except where a taken command shows, or the seconds wrap at 2^48
      a_stepped_commanded : assert (!o_tod.stepped || step_shift_r[4] || set_shift_r[2]);
      if (bus_valid_r && !o_tod.stepped && !sec_wrap) begin
        a_forward : assert (o_tod.now >= now_prev_r);
      end
      a_ns_range : assert (o_tod.now.ns < NS_PER_SEC);

      // The slew moves the increment by at most 1/512 of the addend
      if (bus_valid_r && !set_prev_r) begin
        a_slew_bound : assert (slew_diff <= 41'(addend_prev_r >> SLEW_LIMIT_SHIFT));
      end

      // Slew invariants: limit, step and the addend's ns copies
      a_limit : assert (limit_r == 31'(addend_cur_r >> SLEW_LIMIT_SHIFT));
      a_step_amount : assert (step_amount_r <= 32'(limit_r));
      a_slew_step : assert (40'(slew_step) <= (addend_d1_r >> SLEW_LIMIT_SHIFT));
      a_ns_up : assert (addend_ns_up_r == 9'(addend_d1_r[39:32]) + 9'd1);
      a_ns_down : assert (addend_ns_down_r == 9'(addend_d1_r[39:32]) - 9'd1);

      // Counter lanes stay normalized, and the copies less 10^9 follow their registers
      a_off_ns : assert (off_ns < NS_PER_SEC);
      a_acc_ns : assert (acc_ns_r < NS_PER_SEC);
      a_pub_ns : assert (pub_ns_r < NS_PER_SEC);
      a_off_ns_d1 : assert (off_ns_d1_r < NS_PER_SEC);
      a_add_less : assert (add_ns_less_r == 34'(add_ns_r) - 34'(NS_PER_SEC));
      a_off_less : assert (off_ns_less_d1_r == 34'(off_ns_d1_r) - 34'(NS_PER_SEC));

      // Every word of a snapshot is from the request cycle
      a_snap_valid : assert (o_sts.snap_valid == snap_seen_r);
      if (snap_seen_r) begin
        a_snap_time : assert (o_sts.snap_time == snap_time_r);
        a_snap_epoch : assert (o_sts.snap_epoch == snap_epoch_r);
        a_snap_utc : assert (o_sts.snap_utc_sec == snap_utc_sec_r);
      end

      // The elapsed count is the sum of the addends alone, whatever steps, sets and slews do, and the mark
      // is the count of the last cycle that showed a step or set
      a_elapsed_count : assert (o_elapsed.count == elapsed_ref_d3_r[95:32]);
      a_mark_valid : assert (o_elapsed.mark_valid == (marked_r || o_tod.stepped));
      if (o_tod.stepped) begin
        a_mark_taken : assert (o_elapsed.mark == o_elapsed.count);
      end else if (bus_valid_r) begin
        a_mark_held : assert (o_elapsed.mark == mark_prev_r);
      end
      if (!o_elapsed.mark_valid) begin
        a_mark_reset : assert (o_elapsed.mark == '0);
      end

      // Elapsed lanes against the sum, each lane one cycle behind the one below
      a_elapsed_frac : assert (elapsed_frac_r == elapsed_ref_r[31:0]);
      a_elapsed_ns_carry :
      assert (elapsed_ref_r[95:32] == elapsed_ref_d1_r[95:32] + 64'(elapsed_add_ns_r) +
                                      64'(elapsed_frac_carry_r));
      a_elapsed_low : assert (elapsed_low_r == elapsed_ref_d1_r[63:32]);
      a_elapsed_low_carry :
      assert (elapsed_ref_d1_r[95:64] == elapsed_ref_d2_r[95:64] + 32'(elapsed_low_carry_r));
      a_elapsed_whole : assert ({elapsed_high_r, elapsed_low_d1_r} == elapsed_ref_d2_r[95:32]);
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (checking) begin
      c_sec_edge : cover (o_tod.sec_edge && !o_tod.stepped);
      c_slew_limit :
      cover (bus_valid_r && !set_prev_r && slew_diff != '0 &&
             slew_diff == 41'(addend_prev_r >> SLEW_LIMIT_SHIFT) && eff_r < {1'b0, addend_prev_r});
      c_stepped : cover (o_tod.stepped && step_shift_r[4]);
      c_snap : cover (snap_seen_r && o_sts.snap_utc_sec != '0 && o_tod.now.sec != o_sts.snap_time.sec);
      c_mark_again : cover (o_tod.stepped && marked_r && o_elapsed.mark != mark_prev_r);
    end
  end

endmodule

bind lh_tod lh_tod_fv u_fv (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (i_cfg),
    .o_tod      (o_tod),
    .o_elapsed  (o_elapsed),
    .o_sts      (o_sts),
    .apply_step (apply_step),
    .apply_set  (apply_set),
    .eff_r      (eff_r),
    .addend_d1_r(addend_d1_r),
    .addend_cur_r(addend_cur_r),
    .limit_r(limit_r),
    .step_amount_r(step_amount_r),
    .slew_neg_r(slew_neg_r),
    .slew_term_r(slew_term_r),
    .addend_ns_up_r(addend_ns_up_r),
    .addend_ns_down_r(addend_ns_down_r),
    .off_ns(off_ns),
    .acc_ns_r(u_counter.acc_ns_r),
    .pub_ns_r(u_counter.pub_ns_r),
    .off_ns_d1_r(u_counter.off_ns_d1_r),
    .add_ns_less_r(u_counter.add_ns_less_r),
    .add_ns_r(u_counter.add_ns_r),
    .off_ns_less_d1_r(u_counter.off_ns_less_d1_r),
    .elapsed_frac_r(u_elapsed.frac_r),
    .elapsed_frac_carry_r(u_elapsed.frac_carry_r),
    .elapsed_add_ns_r(u_elapsed.add_ns_r),
    .elapsed_low_r(u_elapsed.low_r),
    .elapsed_low_carry_r(u_elapsed.low_carry_r),
    .elapsed_low_d1_r(u_elapsed.low_d1_r),
    .elapsed_high_r(u_elapsed.high_r)
);
