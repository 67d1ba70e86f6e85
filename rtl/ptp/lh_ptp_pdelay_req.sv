// Peer delay requester.
// A free-running interval timer makes one Pdelay_Req due per interval, and we keep at most one request
// outstanding from the transmitter's take until the next due time or the timeout closes it. Answers are compared
// in the cycle after they arrive and decided in the next, against the identity stored at the take. Two cycles
// after the close or an abandonment, once the last answer that arrived before it is decided, the exchange gets its
// one outcome, and a clean one first runs through the link delay arithmetic.
module lh_ptp_pdelay_req
  import lh_pkg::*;
  import lh_engine_pkg::*;
#(
    parameter int TIMER_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic signed [          7:0] i_log_interval,
    input logic        [         31:0] i_timeout,
    input logic        [          7:0] i_domain,
    input logic        [PORT_ID_W-1:0] i_own_port,

    input logic     i_msg_valid,
    input ptp_msg_t i_msg,

    output logic                     o_preq_valid,
    input  logic                     i_preq_ready,
    input  logic                     i_sent_valid,
    input  tx_kind_e                 i_sent_kind,
    input  logic     [PTP_SEQ_W-1:0] i_sent_seq,
    input  logic                     i_done_valid,
    input  tx_done_t                 i_done,

    output logic         o_link_valid,
    output link_sample_t o_link,
    output pdelay_last_t o_last,
    output logic         o_outstanding,
    output logic         o_sample_seen,

    output logic [N_PCNT-1:0] o_cnt
);

  localparam int SLOT_W = $clog2(TIMER_W + 1);
  localparam logic signed [8:0] SLOT_BASE = 9'sd28;
  localparam logic [TIMER_W-1:0] AGE_MAX = '1;
  localparam int TWO_STEP_BIT = 9;
  localparam int SEC_W = 48;

  // Compare results of the answer being decided
  typedef struct packed {
    logic is_fup;
    logic domain_ok;
    logic open;
    logic seq_ok;
    logic port_ok;
    logic sof_ok;
    logic same_responder;
  } flags_t;

  // Interval timer and request
  logic signed  [          8:0] slot_signed;
  logic         [   SLOT_W-1:0] slot;
  logic         [    TIMER_W:0] span;
  logic         [  TIMER_W-1:0] reload;
  logic         [  TIMER_W-1:0] timer_r;
  logic                         tick;
  logic                         due_r;
  logic                         raise;
  logic                         take;
  preq_state_e                  state_r;
  logic                         held;
  logic                         outstanding;

  // Outstanding request
  logic         [  TIMER_W-1:0] age_r;
  logic                         timeout_hit;
  logic                         close;
  logic                         sent_match;
  logic                         done_match;
  logic                         abandon;
  logic         [PTP_SEQ_W-1:0] seq_r;
  logic         [PORT_ID_W-1:0] port_r;

  // Exchange
  logic                         abandoned_r;
  logic                         t1_known_r;
  ts_t                          t1_r;
  logic         [          3:0] t1_epoch_r;
  logic                         resp_seen_r;
  logic                         multi_r;
  logic                         fup_seen_r;
  logic                         two_step_r;
  logic         [PORT_ID_W-1:0] responder_r;
  logic         [         47:0] t2_sec_r;
  logic         [         31:0] t2_ns_r;
  logic         [         47:0] t3_sec_r;
  logic         [         31:0] t3_ns_r;
  ival_t                        c1_r;
  ival_t                        c2_r;
  ts_t                          t4_r;
  logic         [          3:0] t4_epoch_r;

  // Answer decisions
  logic                         msg_valid_r;
  logic                         arrived_open_r;
  ptp_msg_t                     msg_r;
  flags_t                       flags;
  flags_t                       flags_r;
  logic                         compare_valid_r;
  logic                         deciding;
  logic                         resp_new;
  logic                         resp_other;
  logic                         fup_new;
  logic         [   N_PCNT-1:0] msg_cnt;

  // Outcome
  sec_rel_t                     rel_41;
  sec_rel_t                     rel_32;
  logic                         complete;
  logic                         clean;
  logic         [   N_PCNT-1:0] eval_cnt;
  logic                         calc_valid;
  ival_t                        calc_delay;
  ival_t                        calc_corr;
  logic                         release_now;
  logic                         link_valid_r;
  link_sample_t                 link_r;
  pdelay_last_t                 last_r;
  logic                         sample_seen_r;
  logic         [   N_PCNT-1:0] cnt_r;

  // Interval of 2^(28 + L) cycles, the largest power of two within 2^L seconds, as for Delay_Req
  assign slot_signed = 9'(i_log_interval) + SLOT_BASE;

  always_comb begin
    if (slot_signed < 0) begin
      slot = '0;
    end else if (slot_signed > 9'(TIMER_W)) begin
      slot = SLOT_W'(TIMER_W);
    end else begin
      slot = SLOT_W'(slot_signed);
    end
  end

  assign span   = (TIMER_W + 1)'(1) << slot;
  assign reload = TIMER_W'(span - 1'b1);

  // The timer starts at zero, so the first request is due in the first cycle after a clear
  assign tick   = (timer_r == '0) && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      timer_r <= '0;
    end else if (tick) begin
      timer_r <= reload;
    end else begin
      timer_r <= timer_r - 1'b1;
    end
  end

  // Due bit. A due time while our last request still waits to be taken adds nothing.
  assign raise = due_r && (state_r == PREQ_IDLE) && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      due_r <= 1'b0;
    end else begin
      due_r <= (due_r || (tick && state_r != PREQ_ASK)) && !raise;
    end
  end

  // Valid comes from the state and the reset. The engine gates it with its own clear, which is shorter than ours,
  // and a take in a clear cycle is ignored.
  assign o_preq_valid = (state_r == PREQ_ASK) && i_rst_n;
  assign take = o_preq_valid && i_preq_ready && !i_clear;
  assign held = !(state_r inside {PREQ_IDLE, PREQ_ASK});
  assign outstanding = state_r inside {PREQ_TAKEN, PREQ_OPEN};

  // The due time or the timeout closes the request first, so a report or answer in the close cycle finds it
  // closed
  assign timeout_hit = (i_timeout != '0) && (32'(age_r) >= i_timeout);
  assign close = (tick || timeout_hit) && outstanding && !i_clear;

  // Transmitter reports of our own request
  assign sent_match = i_sent_valid && (i_sent_kind == TX_PDELAY_REQ) && (state_r == PREQ_TAKEN);
  assign done_match = i_done_valid && (i_done.kind == TX_PDELAY_REQ) && (state_r == PREQ_OPEN) && !close
      && (i_done.seq_id == seq_r) && !t1_known_r;
  assign abandon = done_match && !i_done.ok;

  // Exchange state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= PREQ_IDLE;
    end else begin
      case (state_r)
        PREQ_IDLE: begin
          if (raise) begin
            state_r <= PREQ_ASK;
          end
        end
        PREQ_ASK: begin
          if (take) begin
            state_r <= PREQ_TAKEN;
          end
        end
        PREQ_TAKEN: begin
          if (close) begin
            state_r <= PREQ_CLOSE;
          end else if (sent_match) begin
            state_r <= PREQ_OPEN;
          end
        end
        PREQ_OPEN: begin
          if (close || abandon) begin
            state_r <= PREQ_CLOSE;
          end
        end
        PREQ_CLOSE: begin
          state_r <= PREQ_EVAL;
        end
        PREQ_EVAL: begin
          state_r <= clean ? PREQ_CALC : PREQ_IDLE;
        end
        PREQ_CALC: begin
          if (calc_valid) begin
            state_r <= PREQ_IDLE;
          end
        end
        default: begin
          state_r <= PREQ_IDLE;
        end
      endcase
    end
  end

  // Age since the take, 1 in the cycle after it, held at all-ones
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      age_r <= '0;
    end else if (take) begin
      age_r <= TIMER_W'(1);
    end else if (!outstanding) begin
      age_r <= '0;
    end else if (age_r != AGE_MAX) begin
      age_r <= age_r + 1'b1;
    end
  end

  // Identity of the take cycle
  // It is loaded in every cycle before the take rather than on it, to keep the transmitter's late ready off
  // 80 enables. No reset, because it is read only for answers to a held request.
  always_ff @(posedge i_clk) begin
    if (!held) begin
      port_r <= i_own_port;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sent_match) begin
      seq_r <= i_sent_seq;
    end
  end

  // Answers: arrival, compare, decide. Whether the request was open is taken in the arrival cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      msg_valid_r <= 1'b0;
      compare_valid_r <= 1'b0;
    end else begin
      msg_valid_r <= i_msg_valid;
      compare_valid_r <= msg_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_msg_valid) begin
      msg_r <= i_msg;
      arrived_open_r <= (state_r == PREQ_OPEN) && !close && !abandon;
    end
  end

  always_comb begin
    flags.is_fup = (msg_r.msg_type == PTP_PDELAY_RESP_FU);
    flags.domain_ok = (msg_r.domain == i_domain);
    flags.open = arrived_open_r;
    flags.seq_ok = (msg_r.seq_id == seq_r);
    flags.port_ok = (msg_r.req_port == port_r);
    flags.sof_ok = msg_r.sof_ok;
    flags.same_responder = (msg_r.src_port == responder_r);
  end

  always_ff @(posedge i_clk) begin
    if (msg_valid_r) begin
      flags_r <= flags;
    end
  end

  // The request cannot end between the arrival and the decision, because its outcome waits two cycles after the
  // close, so the decision may write the exchange
  assign deciding = compare_valid_r && !i_clear;

  always_comb begin
    msg_cnt = '0;
    resp_new = 1'b0;
    resp_other = 1'b0;
    fup_new = 1'b0;
    if (!flags_r.domain_ok) begin
      msg_cnt[PCNT_DOMAIN] = 1'b1;
    end else if (!(flags_r.open && flags_r.seq_ok)) begin
      msg_cnt[PCNT_STALE] = 1'b1;
    end else if (!flags_r.port_ok) begin
      msg_cnt[PCNT_REQ_PORT] = 1'b1;
    end else if (!flags_r.is_fup) begin
      if (!flags_r.sof_ok) begin
        msg_cnt[PCNT_SOF_BAD] = 1'b1;
      end else if (resp_seen_r && flags_r.same_responder) begin
        msg_cnt[PCNT_DUPLICATE] = 1'b1;
      end else if (resp_seen_r) begin
        resp_other = 1'b1;
      end else begin
        msg_cnt[PCNT_RESP] = 1'b1;
        resp_new = 1'b1;
      end
    end else begin
      if (!(resp_seen_r && two_step_r && flags_r.same_responder)) begin
        msg_cnt[PCNT_FUP_NO_RESP] = 1'b1;
      end else if (fup_seen_r) begin
        msg_cnt[PCNT_DUPLICATE] = 1'b1;
      end else begin
        msg_cnt[PCNT_FUP] = 1'b1;
        fup_new = 1'b1;
      end
    end
  end

  // Exchange flags, cleared at the take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || take) begin
      abandoned_r <= 1'b0;
      t1_known_r  <= 1'b0;
      resp_seen_r <= 1'b0;
      multi_r     <= 1'b0;
      fup_seen_r  <= 1'b0;
    end else begin
      if (abandon) begin
        abandoned_r <= 1'b1;
      end
      if (done_match && i_done.ok) begin
        t1_known_r <= 1'b1;
      end
      if (deciding && resp_new) begin
        resp_seen_r <= 1'b1;
      end
      if (deciding && resp_other) begin
        multi_r <= 1'b1;
      end
      if (deciding && fup_new) begin
        fup_seen_r <= 1'b1;
      end
    end
  end

  // Exchange times. A one-step response stands for its own follow-up, with t3 = t2 and c2 = 0.
  always_ff @(posedge i_clk) begin
    if (done_match && i_done.ok) begin
      t1_r <= i_done.egress;
      t1_epoch_r <= i_done.epoch;
    end
    if (deciding && resp_new) begin
      two_step_r <= msg_r.flags[TWO_STEP_BIT];
      responder_r <= msg_r.src_port;
      t2_sec_r <= msg_r.body_sec;
      t2_ns_r <= msg_r.body_ns;
      c1_r <= msg_r.correction;
      t4_r <= msg_r.sof;
      t4_epoch_r <= msg_r.sof_epoch;
      if (!msg_r.flags[TWO_STEP_BIT]) begin
        t3_sec_r <= msg_r.body_sec;
        t3_ns_r <= msg_r.body_ns;
        c2_r <= '0;
      end
    end
    if (deciding && fup_new) begin
      t3_sec_r <= msg_r.body_sec;
      t3_ns_r <= msg_r.body_ns;
      c2_r <= msg_r.correction;
    end
  end

  function automatic sec_rel_t relation(input logic [SEC_W-1:0] x, input logic [SEC_W-1:0] y);
    return '{same: x == y, ahead: sec_one_ahead(x, y), behind: sec_one_ahead(y, x)};
  endfunction

  // Outcome two cycles after the close or the abandonment
  assign rel_41 = relation(t4_r.sec, t1_r.sec);
  assign rel_32 = relation(t3_sec_r, t2_sec_r);
  assign complete = t1_known_r && resp_seen_r && (!two_step_r || fup_seen_r);
  assign clean = !abandoned_r && !multi_r && complete && (t4_epoch_r == t1_epoch_r) && |rel_41 && |rel_32;

  always_comb begin
    eval_cnt = '0;
    if (state_r == PREQ_EVAL) begin
      if (abandoned_r) begin
        eval_cnt[PCNT_REQ_ABANDONED] = 1'b1;
      end else if (multi_r) begin
        eval_cnt[PCNT_MULTI] = 1'b1;
      end else if (!complete) begin
        eval_cnt[PCNT_LOST] = 1'b1;
      end else if (!clean) begin
        eval_cnt[PCNT_EPOCH] = 1'b1;
      end
    end
  end

  lh_ptp_pdelay_req_calc u_calc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_start (state_r == PREQ_EVAL && clean && !i_clear),
      .i_t1    (t1_r),
      .i_t4    (t4_r),
      .i_t2_sec(t2_sec_r),
      .i_t2_ns (t2_ns_r),
      .i_t3_sec(t3_sec_r),
      .i_t3_ns (t3_ns_r),
      .i_c1    (c1_r),
      .i_c2    (c2_r),
      .i_rel_41(rel_41),
      .i_rel_32(rel_32),
      .o_valid (calc_valid),
      .o_delay (calc_delay),
      .o_corr  (calc_corr)
  );

  // Release of the sample with its status
  assign release_now = calc_valid && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      link_valid_r  <= 1'b0;
      sample_seen_r <= 1'b0;
    end else begin
      link_valid_r <= release_now;
      if (release_now) begin
        sample_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_now) begin
      link_r <= '{delay: calc_delay, seq_id: seq_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else if (release_now) begin
      last_r <= '{
          t1: t1_r,
          t2: '{sec: t2_sec_r, ns: t2_ns_r, subns: '0},
          t3: '{sec: t3_sec_r, ns: t3_ns_r, subns: '0},
          t4: t4_r,
          corr: calc_corr,
          link: calc_delay,
          seq_id: seq_r,
          responder: responder_r
      };
    end
  end

  // Counter pulses, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= (deciding ? msg_cnt : '0) | eval_cnt;
      cnt_r[PCNT_REQ_SENT] <= done_match && i_done.ok;
      cnt_r[PCNT_SAMPLE] <= release_now;
    end
  end

  assign o_link_valid = link_valid_r;
  assign o_link = link_r;
  assign o_last = last_r;
  assign o_outstanding = outstanding;
  assign o_sample_seen = sample_seen_r;
  assign o_cnt = cnt_r;

  // Descriptor fields of no use here
  // verilator lint_off UNUSEDSIGNAL
  logic unused_msg;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_msg = ^{msg_r.version, msg_r.msg_len, msg_r.flags[15:TWO_STEP_BIT+1], msg_r.flags[TWO_STEP_BIT-1:0],
                        msg_r.log_interval};

`ifndef SYNTHESIS
  logic outcome;
  assign outcome = (state_r == PREQ_EVAL && !clean) || (state_r == PREQ_CALC && calc_valid);

  // One request at a time: the take only from the asking state, which holds nothing
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) take |-> !held && state_r == PREQ_ASK);

  // Valid stays up until the take, unless a clear withdraws it
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_preq_valid && !i_preq_ready && !i_clear |=> o_preq_valid || i_clear || !i_rst_n);

  // Every held request ends in exactly one outcome, and only a held one
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(
      {state_r == PREQ_EVAL && !clean, state_r == PREQ_CALC && calc_valid}
  ));
  a_outcome_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) outcome |-> held);
  a_outcome_ends :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) outcome && !i_clear |=> !held);

  // At most one count per decision, and exactly one per outcome
  a_msg_onehot :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(msg_cnt));
  a_msg_counted :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      compare_valid_r && !resp_other |-> $onehot(msg_cnt));
  a_eval_onehot :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r == PREQ_EVAL && !clean |-> $onehot(eval_cnt));
  a_cnt_own :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (cnt_r & ~PCNT_REQUESTER) == '0);

  // The exchange holds still from the close to the outcome, and only an open request takes answers
  a_exchange_still :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && state_r inside {PREQ_EVAL, PREQ_CALC} |=> $stable(
      {t1_r, t4_r, t2_sec_r, t2_ns_r, t3_sec_r, t3_ns_r, c1_r, c2_r, seq_r, responder_r}
  ) || i_clear);
  a_decide_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) deciding && flags_r.open |-> held);

  // Answers arrive at least four cycles apart
  a_msg_spacing :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_msg_valid |-> !msg_valid_r && !compare_valid_r);
`endif

endmodule
