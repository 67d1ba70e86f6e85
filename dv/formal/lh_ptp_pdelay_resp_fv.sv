// Proof checker of lh_ptp_pdelay_resp: the waiting requests, and one Pdelay_Resp then at most one Follow_Up each
module lh_ptp_pdelay_resp_fv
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

    // Internal state that the induction needs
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

  // Same field order as the unit's waiting request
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

  logic started_r = 1'b0;
  logic checking;

  // Transmitter: one frame at a time, one report for each
  logic tx_hold_r;
  logic tx_ours_r;
  tx_kind_e tx_kind_r;
  logic [PTP_SEQ_W-1:0] tx_seq_r;
  logic resp_take;
  logic fup_take;
  logic report_ours;

  // Reference queue and answer phase
  shadow_t model_r[2];
  logic [1:0] count_r;
  phase_e phase_r;
  ts_t model_t3_r;
  shadow_t head;
  shadow_t incoming;
  logic own_domain;
  logic looped;
  logic accept;
  logic resp_report;
  logic fup_report;
  logic finish;
  logic [N_PCNT-1:0] pulse_expect;
  logic [N_PCNT-1:0] pulse_expect_r;
  logic [16:0] subns_diff;
  ival_t correction_expect;
  logic [32:0] low_expect;
  logic [2:0] wait_age_r;
  logic [2:0] fup_age_r;
  logic resp_held_r;
  tx_answer_t resp_held_data_r;
  logic fup_held_r;
  tx_answer_t fup_held_data_r;

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  assign checking  = started_r && i_rst_n;
  assign resp_take = o_resp_valid && i_resp_ready;
  assign fup_take  = o_fup_valid && i_fup_ready;

  // The transmitter takes only while it holds no frame, reports the frame it holds with its kind and sequenceId,
  // and keeps a frame across a clear. Reports of other kinds come at any time.
  always_comb begin
    if (started_r) begin
      assume (!(i_resp_ready && i_fup_ready));
      assume (!i_resp_ready || (o_resp_valid && !tx_hold_r && i_rst_n));
      assume (!i_fup_ready || (o_fup_valid && !tx_hold_r && i_rst_n));
      if (i_done_valid && (i_done.kind == TX_PDELAY_RESP || i_done.kind == TX_PDELAY_FUP)) begin
        assume (i_rst_n && tx_hold_r && i_done.kind == tx_kind_r && i_done.seq_id == tx_seq_r);
      end
    end
  end

  assign report_ours = i_done_valid && tx_hold_r && (i_done.kind == tx_kind_r)
      && (i_done.kind == TX_PDELAY_RESP || i_done.kind == TX_PDELAY_FUP);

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

  // Reference, from the rules at the ports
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

  // Expected counter pulses, one cycle after their event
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

  // Follow_Up correction of the head request
  assign subns_diff = {1'b0, model_t3_r.subns} - {1'b0, head.t2.subns};
  assign correction_expect = head.correction + {{47{subns_diff[16]}}, subns_diff};
  assign low_expect = {1'b0, head.correction[31:0]} + {1'b0, {15{subns_diff[16]}}, subns_diff};

  // Cycles for which the head has waited for its Pdelay_Resp, or its Follow_Up has been due, saturating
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

  // Requests not taken
  always_ff @(posedge i_clk) begin
    resp_held_r <= i_rst_n && !i_clear && o_resp_valid && !i_resp_ready;
    resp_held_data_r <= o_resp;
    fup_held_r <= i_rst_n && !i_clear && o_fup_valid && !i_fup_ready;
    fup_held_data_r <= o_fup;
  end

  always_comb begin
    if (checking) begin
      // Never more than two waiting, and the status shows them
      a_count_bound : assert (count_r <= 2'd2);
      a_waiting : assert (o_waiting == count_r);

      // A Pdelay_Resp for the head, asked for only while it has none, with t2 and a zero correction
      a_resp_when : assert (!o_resp_valid || (count_r != '0 && phase_r == M_WAIT));
      a_resp_seq : assert (!o_resp_valid || o_resp.seq_id == head.seq_id);
      a_resp_port : assert (!o_resp_valid || o_resp.req_port == head.port);
      a_resp_body : assert (!o_resp_valid || (o_resp.body_sec == head.t2.sec && o_resp.body_ns == head.t2.ns));
      a_resp_correction : assert (!o_resp_valid || o_resp.correction == '0);

      // A Follow_Up only after an ok report of its Pdelay_Resp in the same epoch, and only once
      a_fup_when : assert (!o_fup_valid || phase_r == M_FUP_DUE);
      a_fup_seq : assert (!o_fup_valid || (o_fup.seq_id == head.seq_id && o_fup.req_port == head.port));
      a_fup_body : assert (!o_fup_valid || (o_fup.body_sec == model_t3_r.sec && o_fup.body_ns == model_t3_r.ns));
      a_fup_correction : assert (!o_fup_valid || o_fup.correction == correction_expect);
      a_one_request : assert (!(o_resp_valid && o_fup_valid));

      // Held until taken
      a_resp_hold : assert (!resp_held_r || (o_resp_valid && o_resp == resp_held_data_r));
      a_fup_hold : assert (!fup_held_r || (o_fup_valid && o_fup == fup_held_data_r));

      // Each request is answered within a bound once it is the head and the one before it has finished
      a_resp_progress : assert (wait_age_r < 3'd1 || o_resp_valid);
      a_fup_progress : assert (fup_age_r < 3'd2 || o_fup_valid);

      // Counter pulses
      a_pulses : assert (o_cnt_pulse == pulse_expect_r);

      // Induction: transmitter and phase agree
      a_tx_resp : assert ((phase_r == M_RESP) == (tx_hold_r && tx_ours_r && tx_kind_r == TX_PDELAY_RESP));
      a_tx_fup : assert ((phase_r == M_FUP) == (tx_hold_r && tx_ours_r && tx_kind_r == TX_PDELAY_FUP));
      a_tx_kind : assert (!tx_hold_r || tx_kind_r == TX_PDELAY_RESP || tx_kind_r == TX_PDELAY_FUP);
      a_tx_ours : assert (tx_hold_r || !tx_ours_r);
      a_tx_seq : assert (!(tx_hold_r && tx_ours_r) || tx_seq_r == head.seq_id);
      a_phase_count : assert (count_r != '0 || phase_r == M_WAIT);

      // Induction: queue and state agree with the reference
      a_valid_bits : assert (slot_valid_r == ((count_r == '0) ? 2'b00 : (count_r == 2'd1) ? 2'b01 : 2'b11));
      a_slot0 : assert (count_r == '0 || slot0 == SLOT_W'(model_r[0]));
      a_slot1 : assert (count_r != 2'd2 || slot1 == SLOT_W'(model_r[1]));
      a_state_one :
      assert (3'(in_idle) + 3'(in_resp) + 3'(in_resp_out) + 3'(in_sum_low) + 3'(in_sum_high)
          + 3'(in_fup) + 3'(in_fup_out) == 3'd1);
      a_state_wait : assert ((phase_r == M_WAIT) == (in_idle || in_resp));
      a_state_idle : assert (count_r != '0 || in_idle);
      a_state_resp : assert ((phase_r == M_RESP) == in_resp_out);
      a_state_fup_due : assert ((phase_r == M_FUP_DUE) == (in_sum_low || in_sum_high || in_fup));
      a_state_fup : assert ((phase_r == M_FUP) == in_fup_out);
      a_resp_valid : assert (o_resp_valid == in_resp);
      a_fup_valid : assert (o_fup_valid == in_fup);
      a_wait_age : assert (!in_idle || wait_age_r == '0);
      a_fup_age_low : assert (!in_sum_low || fup_age_r == '0);
      a_fup_age_high : assert (!in_sum_high || fup_age_r == 3'd1);
      a_t3 : assert (phase_r == M_WAIT || phase_r == M_RESP || t3_r == model_t3_r);
      a_low_sum :
      assert (!in_sum_high || ({low_carry_r, low_sum_r} == low_expect && diff_negative_r == subns_diff[16]));
    end
  end

  // Reachability
  always_comb begin
    if (checking) begin
      c_two_waiting : cover (count_r == 2'd2 && phase_r == M_FUP);
      c_full : cover (pulse_expect_r[PCNT_RQ_FULL]);
      c_fup_sent : cover (pulse_expect_r[PCNT_FUP_SENT]);
      c_fup_abandoned : cover (pulse_expect_r[PCNT_FUP_ABANDONED]);
      c_epoch_step : cover (resp_report && i_done.ok && i_done.epoch != head.t2_epoch);
      c_resp_abandoned : cover (resp_report && !i_done.ok);
      c_stale_report : cover (i_done_valid && tx_hold_r && !tx_ours_r && o_resp_valid);
      c_negative_wrap : cover (fup_take && o_fup.correction[63] && !head.correction[63] && subns_diff[16] == 1'b0);
      c_accept_and_finish : cover (accept && finish && count_r == 2'd1);
    end
  end

endmodule

bind lh_ptp_pdelay_resp lh_ptp_pdelay_resp_fv #(
    .SLOT_W($bits(slot_r[0]))
) u_fv (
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
