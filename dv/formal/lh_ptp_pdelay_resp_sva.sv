// Concurrent assertions of the lh_ptp_pdelay_resp proof, for simulation
module lh_ptp_pdelay_resp_sva
  import lh_pkg::*;
  import lh_engine_pkg::*;
#(
    parameter int SLOT_W = 260
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_clear,
    input logic       [          7:0] i_domain,
    input logic       [PORT_ID_W-1:0] i_own_port,
    input logic                       i_req_valid,
    input ptp_msg_t                   i_req,
    input logic                       o_resp_valid,
    input tx_answer_t                 o_resp,
    input logic                       i_resp_ready,
    input logic                       o_fup_valid,
    input tx_answer_t                 o_fup,
    input logic                       i_fup_ready,
    input logic                       i_done_valid,
    input tx_done_t                   i_done,
    input logic       [          1:0] o_waiting,
    input logic       [   N_PCNT-1:0] o_cnt_pulse,

    input logic              in_idle,
    input logic              in_resp,
    input logic              in_resp_out,
    input logic              in_sum_low,
    input logic              in_sum_high,
    input logic              in_fup,
    input logic              in_fup_out,
    input logic [       1:0] slot_valid_r,
    input logic [SLOT_W-1:0] slot0,
    input logic [SLOT_W-1:0] slot1,
    input ts_t               t3_r,
    input logic [      31:0] low_sum_r,
    input logic              low_carry_r,
    input logic              diff_negative_r
);

  typedef struct packed {
    logic [PTP_SEQ_W-1:0] seq_id;
    logic [PORT_ID_W-1:0] port;
    ival_t                correction;
    ts_t                  t2;
    logic [3:0]           t2_epoch;
  } shadow_t;

  typedef enum logic [1:0] {
    M_WAIT    = 2'd0,
    M_RESP    = 2'd1,
    M_FUP_DUE = 2'd2,
    M_FUP     = 2'd3
  } phase_e;

  logic                        tx_hold_r;
  logic                        tx_ours_r;
  tx_kind_e                    tx_kind_r;
  logic        [PTP_SEQ_W-1:0] tx_seq_r;
  logic                        resp_take;
  logic                        fup_take;
  logic                        report_ours;
  logic                        report_kind_ours;

  shadow_t                     model_r           [2];
  logic        [          1:0] count_r;
  phase_e                      phase_r;
  ts_t                         model_t3_r;
  shadow_t                     head;
  shadow_t                     incoming;
  logic                        own_domain;
  logic                        looped;
  logic                        accept;
  logic                        resp_report;
  logic                        fup_report;
  logic                        finish;
  logic        [   N_PCNT-1:0] pulse_expect;
  logic        [   N_PCNT-1:0] pulse_expect_r;
  logic        [         16:0] subns_diff;
  ival_t                       correction_expect;
  logic        [         32:0] low_expect;
  logic        [          2:0] wait_age_r;
  logic        [          2:0] fup_age_r;

  // Outcomes seen, for the testbench
  int unsigned                 fup_sent_seen;
  int unsigned                 no_fup_seen;
  int unsigned                 full_seen;
  int unsigned                 stale_seen;

  assign resp_take = o_resp_valid && i_resp_ready;
  assign fup_take = o_fup_valid && i_fup_ready;
  assign report_kind_ours = i_done.kind == TX_PDELAY_RESP || i_done.kind == TX_PDELAY_FUP;
  assign report_ours = i_done_valid && tx_hold_r && (i_done.kind == tx_kind_r) && report_kind_ours;

  // Transmitter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_hold_r <= 1'b0;
      tx_ours_r <= 1'b0;
    end else if (resp_take || fup_take) begin
      tx_hold_r <= 1'b1;
      tx_ours_r <= !i_clear;
      tx_kind_r <= resp_take ? TX_PDELAY_RESP : TX_PDELAY_FUP;
      tx_seq_r  <= resp_take ? o_resp.seq_id : o_fup.seq_id;
    end else if (report_ours) begin
      tx_hold_r <= 1'b0;
      tx_ours_r <= 1'b0;
    end else if (i_clear) begin
      tx_ours_r <= 1'b0;
    end
  end

  // Reference
  assign head = model_r[0];
  assign own_domain = i_req.domain == i_domain;
  assign looped = i_req.src_port == i_own_port;
  assign accept = i_req_valid && own_domain && !looped && i_req.sof_ok && (count_r != 2'd2);
  assign resp_report = (phase_r == M_RESP) && report_ours && (i_done.kind == TX_PDELAY_RESP);
  assign fup_report = (phase_r == M_FUP) && report_ours && (i_done.kind == TX_PDELAY_FUP);
  assign finish = (resp_report && !(i_done.ok && i_done.epoch == head.t2_epoch)) || fup_report;

  always_comb begin
    incoming.seq_id = i_req.seq_id;
    incoming.port = i_req.src_port;
    incoming.correction = i_req.correction;
    incoming.t2 = i_req.sof;
    incoming.t2_epoch = i_req.sof_epoch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
      phase_r <= M_WAIT;
    end else begin
      if (finish) begin
        model_r[0] <= model_r[1];
        phase_r <= M_WAIT;
      end else if (resp_report) begin
        phase_r <= M_FUP_DUE;
        model_t3_r <= i_done.egress;
      end else if (resp_take) begin
        phase_r <= M_RESP;
      end else if (fup_take) begin
        phase_r <= M_FUP;
      end

      if (accept) begin
        if (count_r - 2'(finish) == 2'd0) begin
          model_r[0] <= incoming;
        end else begin
          model_r[1] <= incoming;
        end
      end
      count_r <= count_r + 2'(accept) - 2'(finish);
    end
  end

  always_comb begin
    pulse_expect = '0;
    pulse_expect[PCNT_DOMAIN] = i_req_valid && !own_domain;
    pulse_expect[PCNT_RQ_LOOP] = i_req_valid && own_domain && looped;
    pulse_expect[PCNT_RQ_SOF_BAD] = i_req_valid && own_domain && !looped && !i_req.sof_ok;
    pulse_expect[PCNT_RQ_FULL] = i_req_valid && own_domain && !looped && i_req.sof_ok && (count_r == 2'd2);
    pulse_expect[PCNT_RQ_ANSWER] = accept;
    pulse_expect[PCNT_RESP_SENT] = resp_report && i_done.ok;
    pulse_expect[PCNT_NO_FUP] = resp_report && !(i_done.ok && i_done.epoch == head.t2_epoch);
    pulse_expect[PCNT_FUP_SENT] = fup_report && i_done.ok;
    pulse_expect[PCNT_FUP_ABANDONED] = fup_report && !i_done.ok;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pulse_expect_r <= '0;
    end else begin
      pulse_expect_r <= pulse_expect;
    end
  end

  assign subns_diff = {1'b0, model_t3_r.subns} - {1'b0, head.t2.subns};
  assign correction_expect = head.correction + {{47{subns_diff[16]}}, subns_diff};
  assign low_expect = {1'b0, head.correction[31:0]} + {1'b0, {15{subns_diff[16]}}, subns_diff};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wait_age_r <= '0;
      fup_age_r  <= '0;
    end else begin
      if (phase_r == M_WAIT && count_r != '0 && !resp_take && !finish) begin
        wait_age_r <= wait_age_r + 3'(wait_age_r != '1);
      end else begin
        wait_age_r <= '0;
      end
      if (phase_r == M_FUP_DUE && !fup_take) begin
        fup_age_r <= fup_age_r + 3'(fup_age_r != '1);
      end else begin
        fup_age_r <= '0;
      end
    end
  end

  initial fup_sent_seen = 0;
  initial no_fup_seen = 0;
  initial full_seen = 0;
  initial stale_seen = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && !i_clear) begin
      if (fup_report && i_done.ok) fup_sent_seen <= fup_sent_seen + 1;
      if (pulse_expect[PCNT_NO_FUP]) no_fup_seen <= no_fup_seen + 1;
      if (pulse_expect[PCNT_RQ_FULL]) full_seen <= full_seen + 1;
      if (i_done_valid && report_kind_ours && tx_hold_r && !tx_ours_r) stale_seen <= stale_seen + 1;
    end
  end

  // Transmitter rules, assumed by the proof
  a_env_one_take :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(i_resp_ready && i_fup_ready));
  a_env_resp_take :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_resp_ready |-> o_resp_valid && !tx_hold_r);
  a_env_fup_take :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_fup_ready |-> o_fup_valid && !tx_hold_r);
  a_env_report :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_done_valid && report_kind_ours |-> tx_hold_r && i_done.kind == tx_kind_r && i_done.seq_id == tx_seq_r);

  // Never more than two waiting, and the status shows them
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) count_r <= 2'd2);
  a_waiting :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_waiting == count_r);

  // A Pdelay_Resp for the head, asked for only while it has none, with t2 and a zero correction
  a_resp_when :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_resp_valid |-> count_r != '0 && phase_r == M_WAIT);
  a_resp_seq :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_resp_valid |-> o_resp.seq_id == head.seq_id);
  a_resp_port :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_resp_valid |-> o_resp.req_port == head.port);
  a_resp_body :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_resp_valid |-> o_resp.body_sec == head.t2.sec && o_resp.body_ns == head.t2.ns);
  a_resp_correction :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_resp_valid |-> o_resp.correction == '0);

  // A Follow_Up only after an ok report of its Pdelay_Resp in the same epoch, and only once
  a_fup_when :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_fup_valid |-> phase_r == M_FUP_DUE);
  a_fup_seq :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_fup_valid |-> o_fup.seq_id == head.seq_id && o_fup.req_port == head.port);
  a_fup_body :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_fup_valid |-> o_fup.body_sec == model_t3_r.sec && o_fup.body_ns == model_t3_r.ns);
  a_fup_correction :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_fup_valid |-> o_fup.correction == correction_expect);
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(o_resp_valid && o_fup_valid));

  // Held until taken
  a_resp_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_resp_valid && !i_resp_ready && !i_clear |=> o_resp_valid && $stable(
      o_resp
  ));
  a_fup_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_fup_valid && !i_fup_ready && !i_clear |=> o_fup_valid && $stable(
      o_fup
  ));

  // Progress bounds
  a_resp_progress :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) wait_age_r >= 3'd1 |-> o_resp_valid);
  a_fup_progress :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) fup_age_r >= 3'd2 |-> o_fup_valid);

  // Counter pulses
  a_pulses :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_cnt_pulse == pulse_expect_r);

  // Transmitter and phase agree
  a_tx_kind :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      tx_hold_r |-> tx_kind_r == TX_PDELAY_RESP || tx_kind_r == TX_PDELAY_FUP);
  a_tx_ours :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) tx_ours_r |-> tx_hold_r);
  a_tx_resp :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (phase_r == M_RESP) == (tx_hold_r && tx_ours_r && tx_kind_r == TX_PDELAY_RESP));
  a_tx_fup :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (phase_r == M_FUP) == (tx_hold_r && tx_ours_r && tx_kind_r == TX_PDELAY_FUP));
  a_tx_seq :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      tx_hold_r && tx_ours_r |-> tx_seq_r == head.seq_id);
  a_phase_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) count_r == '0 |-> phase_r == M_WAIT);

  // Queue and state agree with the reference
  a_valid_bits :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      slot_valid_r == ((count_r == '0) ? 2'b00 : (count_r == 2'd1) ? 2'b01 : 2'b11));
  a_slot0 :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) count_r != '0 |-> slot0 == SLOT_W'(model_r[0]));
  a_slot1 :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) count_r == 2'd2 |-> slot1 == SLOT_W'(model_r[1]));
  a_state_one :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      3'(in_idle) + 3'(in_resp) + 3'(in_resp_out) + 3'(in_sum_low) + 3'(in_sum_high) + 3'(in_fup) + 3'(in_fup_out)
      == 3'd1);
  a_state_wait :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (phase_r == M_WAIT) == (in_idle || in_resp));
  a_state_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) count_r == '0 |-> in_idle);
  a_state_resp :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (phase_r == M_RESP) == in_resp_out);
  a_state_fup_due :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (phase_r == M_FUP_DUE) == (in_sum_low || in_sum_high || in_fup));
  a_state_fup :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (phase_r == M_FUP) == in_fup_out);
  a_resp_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_resp_valid == in_resp);
  a_fup_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_fup_valid == in_fup);
  a_wait_age :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) in_idle |-> wait_age_r == '0);
  a_fup_age_low :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) in_sum_low |-> fup_age_r == '0);
  a_fup_age_high :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) in_sum_high |-> fup_age_r == 3'd1);
  a_t3 :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      phase_r == M_FUP_DUE || phase_r == M_FUP |-> t3_r == model_t3_r);
  a_low_sum :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      in_sum_high |-> {low_carry_r, low_sum_r} == low_expect && diff_negative_r == subns_diff[16]);

endmodule

bind lh_ptp_pdelay_resp lh_ptp_pdelay_resp_sva #(
    .SLOT_W($bits(slot_r[0]))
) u_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_clear),
    .i_domain       (i_domain),
    .i_own_port     (i_own_port),
    .i_req_valid    (i_req_valid),
    .i_req          (i_req),
    .o_resp_valid   (o_resp_valid),
    .o_resp         (o_resp),
    .i_resp_ready   (i_resp_ready),
    .o_fup_valid    (o_fup_valid),
    .o_fup          (o_fup),
    .i_fup_ready    (i_fup_ready),
    .i_done_valid   (i_done_valid),
    .i_done         (i_done),
    .o_waiting      (o_waiting),
    .o_cnt_pulse    (o_cnt_pulse),
    .in_idle        (state_r == ANS_IDLE),
    .in_resp        (state_r == ANS_RESP),
    .in_resp_out    (state_r == ANS_RESP_OUT),
    .in_sum_low     (state_r == ANS_SUM_LOW),
    .in_sum_high    (state_r == ANS_SUM_HIGH),
    .in_fup         (state_r == ANS_FUP),
    .in_fup_out     (state_r == ANS_FUP_OUT),
    .slot_valid_r   (slot_valid_r),
    .slot0          (slot_r[0]),
    .slot1          (slot_r[1]),
    .t3_r           (t3_r),
    .low_sum_r      (low_sum_r),
    .low_carry_r    (low_carry_r),
    .diff_negative_r(diff_negative_r)
);
