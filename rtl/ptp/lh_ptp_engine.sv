// PTP slave engine.
// Sync, Follow_Up and Delay_Resp go through a two-entry queue to the decision unit, which takes one every two
// cycles, so the queue never fills at the parser's rate of one message per four cycles. Accepted messages that
// complete a time run through the arithmetic pipeline to the measurement output, and the scheduler asks the
// transmitter for Delay_Reqs. Peer delay messages go to the peer delay unit, and the delay mechanism in force
// changes only at a restart. A restart, or enable low, clears everything except the counters and the last
// status.
module lh_ptp_engine
  import lh_pkg::*;
  import lh_engine_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input tod_bus_t    i_tod,
    input engine_cfg_t i_cfg,

    input pdelay_cfg_t i_pd_cfg,

    input logic [PORT_ID_W-1:0] i_own_port,

    input logic     i_msg_valid,
    input ptp_msg_t i_msg,

    output logic                       o_dreq_req,
    input  logic                       i_dreq_busy,
    input  logic                       i_dreq_sent_valid,
    input  logic       [PTP_SEQ_W-1:0] i_dreq_sent_seq,
    input  logic                       i_dreq_done_valid,
    input  dreq_done_t                 i_dreq_done,

    output logic                       o_preq_valid,
    input  logic                       i_preq_ready,
    output logic                       o_resp_valid,
    output tx_answer_t                 o_resp,
    input  logic                       i_resp_ready,
    output logic                       o_fup_valid,
    output tx_answer_t                 o_fup,
    input  logic                       i_fup_ready,
    input  logic                       i_pd_sent_valid,
    input  tx_kind_e                   i_pd_sent_kind,
    input  logic       [PTP_SEQ_W-1:0] i_pd_sent_seq,
    input  logic                       i_pd_done_valid,
    input  tx_done_t                   i_pd_done,

    output logic        o_meas_valid,
    output ptp_meas_t   o_meas,
    output engine_sts_t o_sts,

    output logic         o_p2p,
    output logic         o_link_valid,
    output link_sample_t o_link,
    output pdelay_sts_t  o_pd_sts
);

  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int TWO_STEP_BIT = 9;

  logic                                        clear;
  logic         [              3:0]            epoch_r;

  // Delay mechanism in force and routing
  logic                                        mech_r;
  logic                                        p2p;
  logic                                        peer_msg;
  logic                                        resp_dropped;
  logic                                        queue_push;
  logic         [              7:0]            dreq_every;

  // Queue
  eng_msg_t                                    entry;
  logic                                        queue_rst_n;
  logic                                        queue_ready;
  logic                                        queue_valid;
  logic                                        queue_pop;
  eng_msg_t                                    queue_head;
  logic         [QUEUE_COUNT_W-1:0]            queue_count;

  // Between the parts
  logic                                        sync_accept;
  logic         [             31:0]            sync_mask;
  logic         [    PTP_SEQ_W-1:0]            last_sync_seq;
  logic                                        resp_accept;
  dreq_state_e                                 dreq_state;
  logic         [    PTP_SEQ_W-1:0]            dreq_seq;
  ts_t                                         dreq_t3;
  logic         [              3:0]            dreq_t3_epoch;
  logic         [    PTP_SEQ_W-1:0]            dreq_trigger;
  logic         [    PORT_ID_W-1:0]            dreq_resp_port;
  logic                                        dreq_due;
  logic                                        dreq_armed;
  logic                                        op_valid;
  eng_op_t                                     op;
  logic                                        res_valid;
  eng_res_t                                    res;
  logic                                        exchange_pending;
  engine_last_t                                last;
  logic                                        master_known;
  logic                                        master_learned;
  logic         [    PORT_ID_W-1:0]            master_port;
  logic                                        sync_pending;

  // Counter pulses
  logic         [       N_ECNT-1:0]            rx_cnt;
  logic                                        cnt_dreq;
  logic                                        cnt_lost;
  logic                                        cnt_abandoned;
  logic                                        cnt_meas;
  logic                                        cnt_coarse;
  logic                                        cnt_epoch_delay;
  logic                                        cnt_range;
  logic         [       N_ECNT-1:0]            cnt_pulse;
  logic         [       N_ECNT-1:0][CNT_W-1:0] cnt_r;
  logic                                        evt_discard_r;
  logic                                        evt_dreq_lost_r;

  assign clear = i_cfg.restart || !i_cfg.enable;

  // Mechanism, loaded only by a restart so that no state ever mixes the two
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mech_r <= MECH_E2E;
    end else if (i_cfg.restart) begin
      mech_r <= i_pd_cfg.mech;
    end
  end

  assign p2p = (mech_r == MECH_P2P);

  // Bus epoch copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
    end else begin
      epoch_r <= i_tod.epoch;
    end
  end

  // Queue of parsed messages, emptied by a clear
  always_comb begin
    entry.msg_type = i_msg.msg_type;
    entry.domain = i_msg.domain;
    entry.two_step = i_msg.flags[TWO_STEP_BIT];
    entry.correction = i_msg.correction;
    entry.src_port = i_msg.src_port;
    entry.seq_id = i_msg.seq_id;
    entry.log_interval = i_msg.log_interval;
    entry.body_sec = i_msg.body_sec;
    entry.body_ns = i_msg.body_ns;
    entry.req_port = i_msg.req_port;
    entry.sof = i_msg.sof;
    entry.sof_epoch = i_msg.sof_epoch;
    entry.sof_ok = i_msg.sof_ok;
  end

  assign queue_rst_n = i_rst_n && !clear;

  // Peer delay messages leave the queue to the peer delay unit, and in peer-to-peer mode so do Delay_Resps,
  // which are only counted there
  assign peer_msg = i_msg.msg_type inside {PTP_PDELAY_REQ, PTP_PDELAY_RESP, PTP_PDELAY_RESP_FU};
  assign resp_dropped = p2p && (i_msg.msg_type == PTP_DELAY_RESP);
  assign queue_push = i_msg_valid && !peer_msg && !resp_dropped;

  lh_fifo #(
      .WIDTH($bits(eng_msg_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_valid(queue_push),
      .o_ready(queue_ready),
      .i_data (entry),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  // Decisions
  lh_ptp_engine_rx u_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_domain        (i_cfg.domain),
      .i_learn         (i_cfg.learn),
      .i_master_port   (i_cfg.master_port),
      .i_resp_port     (dreq_resp_port),
      .i_epoch         (epoch_r),
      .i_queue_valid   (queue_valid),
      .i_queue_msg     (queue_head),
      .o_queue_pop     (queue_pop),
      .i_dreq_state    (dreq_state),
      .i_dreq_seq      (dreq_seq),
      .i_dreq_t3       (dreq_t3),
      .i_dreq_t3_epoch (dreq_t3_epoch),
      .i_dreq_trigger  (dreq_trigger),
      .o_sync_accept   (sync_accept),
      .o_sync_mask     (sync_mask),
      .o_last_sync_seq (last_sync_seq),
      .o_resp_accept   (resp_accept),
      .o_op_valid      (op_valid),
      .o_op            (op),
      .o_cnt           (rx_cnt),
      .o_master_known  (master_known),
      .o_master_learned(master_learned),
      .o_master_port   (master_port),
      .o_sync_pending  (sync_pending)
  );

  // Delay_Req schedule, never armed in peer-to-peer mode
  assign dreq_every = p2p ? '0 : i_cfg.dreq_every;

  lh_ptp_engine_dreq u_dreq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (clear),
      .i_every          (dreq_every),
      .i_timeout        (i_cfg.dreq_timeout),
      .i_seed           (i_cfg.dreq_seed),
      .i_own_port       (i_own_port),
      .i_sync_accept    (sync_accept),
      .i_sync_mask      (sync_mask),
      .i_last_sync_seq  (last_sync_seq),
      .i_resp_accept    (resp_accept),
      .o_dreq_req       (o_dreq_req),
      .i_dreq_busy      (i_dreq_busy),
      .i_dreq_sent_valid(i_dreq_sent_valid),
      .i_dreq_sent_seq  (i_dreq_sent_seq),
      .i_dreq_done_valid(i_dreq_done_valid),
      .i_dreq_done      (i_dreq_done),
      .o_state          (dreq_state),
      .o_seq            (dreq_seq),
      .o_t3             (dreq_t3),
      .o_t3_epoch       (dreq_t3_epoch),
      .o_trigger        (dreq_trigger),
      .o_resp_port      (dreq_resp_port),
      .o_due            (dreq_due),
      .o_armed          (dreq_armed),
      .o_cnt_dreq       (cnt_dreq),
      .o_cnt_lost       (cnt_lost),
      .o_cnt_abandoned  (cnt_abandoned)
  );

  // Timestamp arithmetic
  lh_ptp_engine_arith u_arith (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_op_valid (op_valid),
      .i_op       (op),
      .o_res_valid(res_valid),
      .o_res      (res)
  );

  // Measurements
  lh_ptp_engine_out u_out (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (clear),
      .i_res_valid       (res_valid),
      .i_res             (res),
      .o_meas_valid      (o_meas_valid),
      .o_meas            (o_meas),
      .o_last            (last),
      .o_exchange_pending(exchange_pending),
      .o_cnt_meas        (cnt_meas),
      .o_cnt_coarse      (cnt_coarse),
      .o_cnt_epoch_delay (cnt_epoch_delay),
      .o_cnt_range       (cnt_range)
  );

  // Peer delay
  lh_ptp_pdelay u_pdelay (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (clear),
      .i_p2p             (p2p),
      .i_cfg             (i_pd_cfg),
      .i_domain          (i_cfg.domain),
      .i_own_port        (i_own_port),
      .i_msg_valid       (i_msg_valid && peer_msg && !clear),
      .i_msg             (i_msg),
      .i_delay_resp_valid(i_msg_valid && resp_dropped && !clear),
      .o_preq_valid      (o_preq_valid),
      .i_preq_ready      (i_preq_ready),
      .o_resp_valid      (o_resp_valid),
      .o_resp            (o_resp),
      .i_resp_ready      (i_resp_ready),
      .o_fup_valid       (o_fup_valid),
      .o_fup             (o_fup),
      .i_fup_ready       (i_fup_ready),
      .i_sent_valid      (i_pd_sent_valid),
      .i_sent_kind       (i_pd_sent_kind),
      .i_sent_seq        (i_pd_sent_seq),
      .i_done_valid      (i_pd_done_valid),
      .i_done            (i_pd_done),
      .o_link_valid      (o_link_valid),
      .o_link            (o_link),
      .o_sts             (o_pd_sts)
  );

  assign o_p2p = p2p;

  // Counters
  always_comb begin
    cnt_pulse = rx_cnt;
    cnt_pulse[ECNT_DREQ] = cnt_dreq;
    cnt_pulse[ECNT_DREQ_LOST] = cnt_lost;
    cnt_pulse[ECNT_DREQ_ABANDONED] = cnt_abandoned;
    cnt_pulse[ECNT_MEAS] = cnt_meas;
    cnt_pulse[ECNT_COARSE] = cnt_coarse;
    cnt_pulse[ECNT_EPOCH_DELAY] = cnt_epoch_delay;
    cnt_pulse[ECNT_RANGE] = cnt_range;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
      evt_discard_r <= 1'b0;
      evt_dreq_lost_r <= 1'b0;
    end else begin
      for (int index = 0; index < N_ECNT; index++) begin
        if (cnt_pulse[index]) begin
          cnt_r[index] <= cnt_r[index] + 1'b1;
        end
      end
      evt_discard_r   <= |(cnt_pulse & ECNT_DISCARDS);
      evt_dreq_lost_r <= cnt_lost || cnt_abandoned;
    end
  end

  // Status
  always_comb begin
    o_sts.master_known = master_known;
    o_sts.master_learned = master_learned;
    o_sts.master_port = master_port;
    o_sts.sync_pending = sync_pending;
    o_sts.dreq_state = dreq_state;
    o_sts.dreq_due = dreq_due;
    o_sts.dreq_armed = dreq_armed;
    o_sts.exchange_pending = exchange_pending;
    o_sts.cnt = cnt_r;
    o_sts.last = last;
    o_sts.evt_discard = evt_discard_r;
    o_sts.evt_dreq_lost = evt_dreq_lost_r;
  end

  // Fields of the bus and message that the engine has no use for
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_inputs = ^{i_tod.now, i_tod.sec_edge, i_tod.stepped, i_msg.version, i_msg.msg_len,
                           i_msg.flags[15:TWO_STEP_BIT+1], i_msg.flags[TWO_STEP_BIT-1:0], queue_count};

`ifndef SYNTHESIS
  // Rx counter pulses stay within the rx's own counters
  a_rx_counters :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (rx_cnt & ((N_ECNT'(1) << ECNT_DREQ) | (N_ECNT'(1) << ECNT_DREQ_LOST)
               | (N_ECNT'(1) << ECNT_DREQ_ABANDONED) | (N_ECNT'(1) << ECNT_MEAS)
               | (N_ECNT'(1) << ECNT_COARSE) | (N_ECNT'(1) << ECNT_EPOCH_DELAY)
               | (N_ECNT'(1) << ECNT_RANGE))) == '0);

  // The parser sends only these six types, at least four cycles apart, so the queue always has room
  a_msg_type :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_msg_valid |-> i_msg.msg_type inside {PTP_SYNC, PTP_FOLLOW_UP, PTP_DELAY_RESP, PTP_PDELAY_REQ,
                                             PTP_PDELAY_RESP, PTP_PDELAY_RESP_FU});

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) queue_push && !clear |-> queue_ready);

  // The mechanism moves only with a restart, and in peer-to-peer mode no Delay_Req is asked for
  a_mech_restart :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      $past(i_rst_n) && !$stable(mech_r) |-> $past(i_cfg.restart));
  a_p2p_no_dreq :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) p2p |-> !o_dreq_req);
`endif

endmodule
