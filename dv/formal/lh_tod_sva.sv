// Concurrent assertions of the lh_tod proof, for simulation
module lh_tod_sva (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input lh_pkg::tod_cfg_t        i_cfg,
    input lh_pkg::tod_bus_t        o_tod,
    input lh_pkg::elapsed_t        o_elapsed,
    input lh_pkg::tod_sts_t        o_sts,
    input logic                    apply_step,
    input logic                    apply_set,
    input logic             [40:0] eff_r,
    input logic             [39:0] addend_d1_r
);

  import lh_pkg::*;

  localparam int SLEW_LIMIT_SHIFT = 9;

  logic bus_valid_r;
  logic [4:0] step_shift_r;
  logic [2:0] set_shift_r;
  logic sec_wrap;
  logic [39:0] addend_prev_r;
  logic set_prev_r;
  logic [40:0] slew_diff;
  logic snap_seen_r;
  ts_t snap_time_r;
  logic [3:0] snap_epoch_r;
  logic [47:0] snap_utc_sec_r;
  logic [95:0] elapsed_ref_r;
  logic [95:0] elapsed_ref_d1_r;
  logic [95:0] elapsed_ref_d2_r;
  logic [95:0] elapsed_ref_d3_r;
  logic marked_r;
  int unsigned steps_seen;
  int unsigned slew_limit_seen;
  int unsigned snaps_seen;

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
  end

  assign sec_wrap = o_tod.sec_edge && o_tod.now.sec == '0;

  always_ff @(posedge i_clk) begin
    addend_prev_r <= addend_d1_r;
    set_prev_r <= i_rst_n && apply_set;
  end

  assign slew_diff = (eff_r >= {1'b0, addend_prev_r}) ? eff_r - {1'b0, addend_prev_r} :
      {1'b0, addend_prev_r} - eff_r;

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
  end

  // Steps shown, slew steps at the limit and snapshots taken, for the testbench
  initial steps_seen = 0;
  initial slew_limit_seen = 0;
  initial snaps_seen = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && o_tod.stepped) begin
      steps_seen <= steps_seen + 1;
    end
    if (i_rst_n && bus_valid_r && !set_prev_r && slew_diff != '0 &&
        slew_diff == 41'(addend_prev_r >> SLEW_LIMIT_SHIFT)) begin
      slew_limit_seen <= slew_limit_seen + 1;
    end
    if (i_rst_n && i_cfg.snap_req) begin
      snaps_seen <= snaps_seen + 1;
    end
  end

  // Time goes forward except where a taken command shows, or the seconds wrap at 2^48
  a_stepped_commanded :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_tod.stepped |-> step_shift_r[4] || set_shift_r[2]);
  a_forward :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      bus_valid_r && !o_tod.stepped && !sec_wrap |-> o_tod.now >= $past(o_tod.now));
  a_ns_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_tod.now.ns < NS_PER_SEC);

  // The slew moves the increment by at most 1/512 of the addend
  a_slew_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      bus_valid_r && !set_prev_r |-> slew_diff <= 41'(addend_prev_r >> SLEW_LIMIT_SHIFT));

  // Every word of a snapshot is from the request cycle
  a_snap :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_cfg.snap_req |=> o_sts.snap_valid && o_sts.snap_time == $past(o_tod.now) &&
      o_sts.snap_epoch == $past(o_tod.epoch) && o_sts.snap_utc_sec == $past(o_sts.utc_sec));
  a_snap_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_sts.snap_valid |-> snap_seen_r && o_sts.snap_time == snap_time_r &&
      o_sts.snap_epoch == snap_epoch_r && o_sts.snap_utc_sec == snap_utc_sec_r);

  // The elapsed count is the sum of the addends alone, whatever steps, sets and slews do, and the mark is the
  // count of the last cycle that showed a step or set
  a_elapsed_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_elapsed.count == elapsed_ref_d3_r[95:32]);
  a_mark_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_elapsed.mark_valid == (marked_r || o_tod.stepped));
  a_mark_taken :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_tod.stepped |-> o_elapsed.mark == o_elapsed.count);
  a_mark_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      bus_valid_r && !o_tod.stepped |-> o_elapsed.mark == $past(o_elapsed.mark));
  a_mark_reset :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !o_elapsed.mark_valid |-> o_elapsed.mark == '0);

endmodule

bind lh_tod lh_tod_sva u_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (i_cfg),
    .o_tod      (o_tod),
    .o_elapsed  (o_elapsed),
    .o_sts      (o_sts),
    .apply_step (apply_step),
    .apply_set  (apply_set),
    .eff_r      (eff_r),
    .addend_d1_r(addend_d1_r)
);
