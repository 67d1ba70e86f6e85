// Peer delay unit of the PTP engine: our own requester, the responder that answers the link's requests, and
// their counters. In end-to-end mode both are held cleared and every peer delay message is only counted. In
// peer-to-peer mode Pdelay_Req goes to the responder and the answers to our requests go to the requester.
module lh_ptp_pdelay
  import lh_pkg::*;
  import lh_engine_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_clear,
    input logic        i_p2p,
    input pdelay_cfg_t i_cfg,

    input logic [          7:0] i_domain,
    input logic [PORT_ID_W-1:0] i_own_port,

    input logic     i_msg_valid,
    input ptp_msg_t i_msg,
    input logic     i_delay_resp_valid,

    output logic                       o_preq_valid,
    input  logic                       i_preq_ready,
    output logic                       o_resp_valid,
    output tx_answer_t                 o_resp,
    input  logic                       i_resp_ready,
    output logic                       o_fup_valid,
    output tx_answer_t                 o_fup,
    input  logic                       i_fup_ready,
    input  logic                       i_sent_valid,
    input  tx_kind_e                   i_sent_kind,
    input  logic       [PTP_SEQ_W-1:0] i_sent_seq,
    input  logic                       i_done_valid,
    input  tx_done_t                   i_done,

    output logic         o_link_valid,
    output link_sample_t o_link,
    output pdelay_sts_t  o_sts
);

  logic                                 unit_clear;
  logic                                 preq_valid;
  logic                                 is_req;
  logic                                 req_valid;
  logic                                 answer_valid;
  logic                                 ignored_r;
  logic                                 delay_resp_r;

  logic         [N_PCNT-1:0]            requester_cnt;
  logic         [N_PCNT-1:0]            responder_cnt;
  logic         [N_PCNT-1:0]            mode_cnt;
  logic         [N_PCNT-1:0][CNT_W-1:0] cnt_r;
  logic                                 evt_sample_r;
  logic                                 evt_discard_r;

  pdelay_last_t                         last;
  logic                                 outstanding;
  logic                                 sample_seen;
  logic         [       1:0]            waiting;

  // Both halves rest while end-to-end is in force
  assign unit_clear = i_clear || !i_p2p;

  // Routing by type
  assign is_req = (i_msg.msg_type == PTP_PDELAY_REQ);
  assign req_valid = i_msg_valid && is_req && !unit_clear;
  assign answer_valid = i_msg_valid && !is_req && !unit_clear;

  lh_ptp_pdelay_req u_req (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (unit_clear),
      .i_log_interval(i_cfg.log_interval),
      .i_timeout     (i_cfg.timeout),
      .i_domain      (i_domain),
      .i_own_port    (i_own_port),
      .i_msg_valid   (answer_valid),
      .i_msg         (i_msg),
      .o_preq_valid  (preq_valid),
      .i_preq_ready  (i_preq_ready),
      .i_sent_valid  (i_sent_valid),
      .i_sent_kind   (i_sent_kind),
      .i_sent_seq    (i_sent_seq),
      .i_done_valid  (i_done_valid),
      .i_done        (i_done),
      .o_link_valid  (o_link_valid),
      .o_link        (o_link),
      .o_last        (last),
      .o_outstanding (outstanding),
      .o_sample_seen (sample_seen),
      .o_cnt         (requester_cnt)
  );

  lh_ptp_pdelay_resp u_resp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (unit_clear),
      .i_domain    (i_domain),
      .i_own_port  (i_own_port),
      .i_req_valid (req_valid),
      .i_req       (i_msg),
      .o_resp_valid(o_resp_valid),
      .o_resp      (o_resp),
      .i_resp_ready(i_resp_ready),
      .o_fup_valid (o_fup_valid),
      .o_fup       (o_fup),
      .i_fup_ready (i_fup_ready),
      .i_done_valid(i_done_valid),
      .i_done      (i_done),
      .o_waiting   (waiting),
      .o_cnt_pulse (responder_cnt)
  );

  // Nothing is asked in a restart cycle, so the transmitter takes no request that the restart drops
  assign o_preq_valid = preq_valid && !i_clear;

  // Messages of the other mechanism, counted one cycle after they arrive
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ignored_r <= 1'b0;
      delay_resp_r <= 1'b0;
    end else begin
      ignored_r <= i_msg_valid && !i_p2p;
      delay_resp_r <= i_delay_resp_valid && i_p2p;
    end
  end

  always_comb begin
    mode_cnt = '0;
    mode_cnt[PCNT_E2E_IGNORED] = ignored_r;
    mode_cnt[PCNT_P2P_DELAY_RESP] = delay_resp_r;
  end

  // Counters. The requester and responder share DOMAIN, so each counter adds every source.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
      evt_sample_r <= 1'b0;
      evt_discard_r <= 1'b0;
    end else begin
      for (int index = 0; index < N_PCNT; index++) begin
        if (requester_cnt[index] || responder_cnt[index] || mode_cnt[index]) begin
          cnt_r[index] <= cnt_r[index] + CNT_W'(requester_cnt[index]) + CNT_W'(responder_cnt[index])
              + CNT_W'(mode_cnt[index]);
        end
      end
      evt_sample_r  <= requester_cnt[PCNT_SAMPLE];
      evt_discard_r <= |((requester_cnt | responder_cnt | mode_cnt) & PCNT_DISCARDS);
    end
  end

  // Status
  always_comb begin
    o_sts.mech_cur = i_p2p ? MECH_P2P : MECH_E2E;
    o_sts.req_outstanding = outstanding;
    o_sts.sample_seen = sample_seen;
    o_sts.resp_waiting = waiting;
    o_sts.last = last;
    o_sts.cnt = cnt_r;
    o_sts.evt_sample = evt_sample_r;
    o_sts.evt_discard = evt_discard_r;
  end

  // The engine reads the mechanism
  // verilator lint_off UNUSEDSIGNAL
  logic unused_mech;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_mech = i_cfg.mech;

`ifndef SYNTHESIS
  // Each source keeps to its own counters, apart from the shared DOMAIN
  a_requester_own :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (requester_cnt & ~PCNT_REQUESTER) == '0);
  a_responder_own :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (responder_cnt & PCNT_REQUESTER & ~(N_PCNT'(1) << PCNT_DOMAIN)) == '0);

  // A counter moves only in the cycle after a pulse of one of its sources
  for (genvar index = 0; index < N_PCNT; index++) begin : g_cnt_check
    a_cnt_event :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
        i_rst_n
    ) && !$stable(
        cnt_r[index]
    ) |-> $past(
        requester_cnt[index] || responder_cnt[index] || mode_cnt[index]
    ));
  end

  // Nothing of the peer delay unit moves in end-to-end mode but the count of ignored messages
  a_e2e_quiet :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !i_p2p |-> !o_preq_valid && !o_resp_valid && !o_fup_valid && !o_link_valid);
`endif

endmodule
