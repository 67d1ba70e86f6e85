// PTP engine measurement output.
// A finished delay exchange waits as the pending exchange until the next normal measurement, which carries
// it as fresh when its t3 epoch matches the measurement's t2 epoch. The measurement and the last-measurement
// status are registered together.
module lh_ptp_engine_out
  import lh_pkg::*;
  import lh_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic     i_res_valid,
    input eng_res_t i_res,

    output logic         o_meas_valid,
    output ptp_meas_t    o_meas,
    output engine_last_t o_last,
    output logic         o_exchange_pending,

    output logic o_cnt_meas,
    output logic o_cnt_coarse,
    output logic o_cnt_epoch_delay,
    output logic o_cnt_range
);

  typedef struct packed {
    ival_t                sm;
    ts_t                  t3;
    ts_t                  t4;
    logic [PTP_SEQ_W-1:0] trigger;
  } exchange_t;

  logic                         pend_valid_r;
  logic         [          3:0] pend_epoch_r;
  exchange_t                    pend_r;
  exchange_t                    cur_r;
  logic                         take_resp;
  logic                         take_meas;
  logic                         normal;
  logic                         fresh;
  ival_t                        used_sm;
  ts_t                          used_t3;
  ts_t                          used_t4;
  logic         [PTP_SEQ_W-1:0] used_trigger;
  ptp_meas_t                    meas_next;
  engine_last_t                 last_next;
  logic                         meas_valid_r;
  ptp_meas_t                    meas_r;
  engine_last_t                 last_r;

  assign take_resp = i_res_valid && i_res.resp && !i_res.range_err;
  assign take_meas = i_res_valid && !i_res.resp && !i_res.range_err;
  assign normal = take_meas && !i_res.coarse;
  assign fresh = pend_valid_r && (pend_epoch_r == i_res.ref_epoch);
  assign used_sm = fresh ? pend_r.sm : cur_r.sm;
  assign used_t3 = fresh ? pend_r.t3 : cur_r.t3;
  assign used_t4 = fresh ? pend_r.t4 : cur_r.t4;
  assign used_trigger = fresh ? pend_r.trigger : cur_r.trigger;

  // Exchanges
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pend_valid_r <= 1'b0;
      pend_epoch_r <= '0;
      pend_r <= '0;
      cur_r <= '0;
    end else if (take_resp) begin
      pend_valid_r <= 1'b1;
      pend_epoch_r <= i_res.ref_epoch;
      pend_r <= '{sm: i_res.diff, t3: i_res.ref_ts, t4: i_res.base_sum, trigger: i_res.seq_id};
    end else if (normal) begin
      pend_valid_r <= 1'b0;
      if (fresh) begin
        cur_r <= pend_r;
      end
    end
  end

  // Measurement
  always_comb begin
    meas_next = '0;
    meas_next.seq_id = i_res.seq_id;
    meas_next.log_interval = i_res.log_interval;
    meas_next.epoch = i_res.ref_epoch;
    if (i_res.coarse) begin
      meas_next.coarse = 1'b1;
      meas_next.coarse_sec = i_res.coarse_sec;
      meas_next.coarse_ns = i_res.coarse_ns;
      meas_next.coarse_subns = i_res.coarse_subns;
    end else begin
      meas_next.ms = i_res.diff;
      meas_next.sm = used_sm;
      meas_next.sm_fresh = fresh;
      meas_next.sm_seq_id = used_trigger;
    end
  end

  always_comb begin
    last_next = '0;
    last_next.t1 = i_res.base_sum;
    last_next.t2 = i_res.ref_ts;
    last_next.seq_id = i_res.seq_id;
    last_next.log_interval = i_res.log_interval;
    last_next.epoch = i_res.ref_epoch;
    last_next.coarse = i_res.coarse;
    if (!i_res.coarse) begin
      last_next.t3 = used_t3;
      last_next.t4 = used_t4;
      last_next.ms = i_res.diff;
      last_next.sm = used_sm;
      last_next.sm_seq_id = used_trigger;
      last_next.sm_fresh = fresh;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      meas_valid_r <= 1'b0;
    end else begin
      meas_valid_r <= take_meas;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_meas) begin
      meas_r <= meas_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else if (take_meas && !i_clear) begin
      last_r <= last_next;
    end
  end

  // Counter pulses, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_cnt_meas <= 1'b0;
      o_cnt_coarse <= 1'b0;
      o_cnt_epoch_delay <= 1'b0;
      o_cnt_range <= 1'b0;
    end else begin
      o_cnt_meas <= take_meas;
      o_cnt_coarse <= take_meas && i_res.coarse;
      o_cnt_epoch_delay <= normal && pend_valid_r && !fresh;
      o_cnt_range <= i_res_valid && i_res.range_err;
    end
  end

  assign o_meas_valid = meas_valid_r;
  assign o_meas = meas_r;
  assign o_last = last_r;
  assign o_exchange_pending = pend_valid_r;

`ifndef SYNTHESIS
  // The measurement and its status change together
  a_last_with_meas :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      last_r
  ) |-> o_meas_valid);

  // Only a normal measurement is fresh
  a_fresh_normal :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_meas_valid && o_meas.sm_fresh |-> !o_meas.coarse);
`endif

endmodule
