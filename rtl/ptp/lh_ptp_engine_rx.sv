// PTP engine message decisions.
// One queued message is taken every two cycles: the first cycle compares it with the engine state and
// registers the results, the second applies the rules of its message type in order and updates the master,
// the sequence history and the pending Sync. A message that completes t1 or t4 issues one arithmetic
// operation. State changes only in the decision cycle, so the next message always compares against it.
module lh_ptp_engine_rx
  import lh_pkg::*;
  import lh_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [          7:0] i_domain,
    input logic                 i_learn,
    input logic [PORT_ID_W-1:0] i_master_port,
    input logic [PORT_ID_W-1:0] i_resp_port,
    input logic [          3:0] i_epoch,

    input  logic     i_queue_valid,
    input  eng_msg_t i_queue_msg,
    output logic     o_queue_pop,

    input dreq_state_e                 i_dreq_state,
    input logic        [PTP_SEQ_W-1:0] i_dreq_seq,
    input ts_t                         i_dreq_t3,
    input logic        [          3:0] i_dreq_t3_epoch,
    input logic        [PTP_SEQ_W-1:0] i_dreq_trigger,

    output logic                 o_sync_accept,
    output logic [         31:0] o_sync_mask,
    output logic [PTP_SEQ_W-1:0] o_last_sync_seq,
    output logic                 o_resp_accept,

    output logic    o_op_valid,
    output eng_op_t o_op,

    output logic [   N_ECNT-1:0] o_cnt,
    output logic                 o_master_known,
    output logic                 o_master_learned,
    output logic [PORT_ID_W-1:0] o_master_port,
    output logic                 o_sync_pending
);

  localparam int MASK_W = 32;
  localparam int SLOT_W = 6;
  localparam logic signed [8:0] SLOT_BASE = 9'sd28;

  typedef enum logic [1:0] {
    PHASE_IDLE    = 2'd0,
    PHASE_COMPARE = 2'd1,
    PHASE_DECIDE  = 2'd2
  } phase_e;

  // Compare results of the message being decided
  typedef struct packed {
    logic              is_sync;
    logic              is_fup;
    logic              is_resp;
    logic              domain_ok;
    logic              master_known;
    logic              master_match;
    logic              own_match;
    logic              duplicate;
    logic              stale;
    logic              pend_match;
    logic [MASK_W-1:0] mask;
  } flags_t;

  // Pending two-step Sync
  typedef struct packed {
    logic [PORT_ID_W-1:0] src_port;
    logic [PTP_SEQ_W-1:0] seq_id;
    ival_t                correction;
    logic signed [7:0]    log_interval;
    ts_t                  sof;
    logic [3:0]           sof_epoch;
  } pend_t;

  phase_e                      phase_r;
  eng_msg_t                    msg_r;
  flags_t                      flags;
  flags_t                      flags_r;

  // Master and history
  logic                        learned_r;
  logic        [PORT_ID_W-1:0] learned_port_r;
  logic        [PORT_ID_W-1:0] master_use;
  logic                        master_known;
  logic                        learned_next;
  logic        [PORT_ID_W-1:0] learned_port_next;
  logic                        sts_known_r;
  logic        [PORT_ID_W-1:0] sts_port_r;
  logic                        sync_hist_valid_r;
  logic        [PTP_SEQ_W-1:0] sync_hist_r;
  logic                        fup_hist_valid_r;
  logic        [PTP_SEQ_W-1:0] fup_hist_r;
  logic                        resp_hist_valid_r;
  logic        [PTP_SEQ_W-1:0] resp_hist_r;
  logic                        pend_valid_r;
  pend_t                       pend_r;

  // Compare terms
  logic                        hist_valid;
  logic        [PTP_SEQ_W-1:0] hist_seq;
  logic        [PTP_SEQ_W-1:0] seq_diff;
  logic signed [          8:0] slot_signed;
  logic        [   SLOT_W-1:0] slot;

  // Decision
  logic                        deciding;
  logic                        learn_now;
  logic                        sync_ok;
  logic                        fup_ok;
  logic                        resp_ok;
  logic                        bus_epoch_ok;
  logic        [   N_ECNT-1:0] cnt_next;
  logic                        op_next_valid;
  eng_op_t                     op_next;
  eng_op_t                     op_r;
  logic                        op_valid_r;
  logic        [   N_ECNT-1:0] cnt_r;

  assign deciding = (phase_r == PHASE_DECIDE) && !i_clear;
  assign o_queue_pop = i_queue_valid && (phase_r != PHASE_COMPARE) && !i_clear;

  // Decision phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      phase_r <= PHASE_IDLE;
    end else if (o_queue_pop) begin
      phase_r <= PHASE_COMPARE;
    end else if (phase_r == PHASE_COMPARE) begin
      phase_r <= PHASE_DECIDE;
    end else begin
      phase_r <= PHASE_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_queue_pop) begin
      msg_r <= i_queue_msg;
    end
  end

  // Master in use
  assign master_use   = i_learn ? learned_port_r : i_master_port;
  assign master_known = !i_learn || learned_r;

  // Sequence history of the message's own type
  always_comb begin
    hist_valid = 1'b0;
    hist_seq   = '0;
    case (msg_r.msg_type)
      PTP_SYNC: begin
        hist_valid = sync_hist_valid_r;
        hist_seq   = sync_hist_r;
      end
      PTP_FOLLOW_UP: begin
        hist_valid = fup_hist_valid_r;
        hist_seq   = fup_hist_r;
      end
      PTP_DELAY_RESP: begin
        hist_valid = resp_hist_valid_r;
        hist_seq   = resp_hist_r;
      end
      default: begin
        hist_valid = 1'b0;
        hist_seq   = '0;
      end
    endcase
  end

  assign seq_diff = msg_r.seq_id - hist_seq;

  // Delay mask: 2^(28 + L) - 1 cycles, the largest power of two within 2^L seconds
  assign slot_signed = 9'(msg_r.log_interval) + SLOT_BASE;

  always_comb begin
    if (slot_signed < 0) begin
      slot = '0;
    end else if (slot_signed > 9'sd32) begin
      slot = SLOT_W'(32);
    end else begin
      slot = slot_signed[SLOT_W-1:0];
    end
  end

  // Compare phase
  always_comb begin
    flags.is_sync = (msg_r.msg_type == PTP_SYNC);
    flags.is_fup = (msg_r.msg_type == PTP_FOLLOW_UP);
    flags.is_resp = (msg_r.msg_type == PTP_DELAY_RESP);
    flags.domain_ok = (msg_r.domain == i_domain);
    flags.master_known = master_known;
    flags.master_match = (msg_r.src_port == master_use);
    flags.own_match = (msg_r.req_port == i_resp_port);
    flags.duplicate = hist_valid && (seq_diff == '0);
    flags.stale = hist_valid && seq_diff[PTP_SEQ_W-1];
    flags.pend_match = pend_valid_r && (pend_r.seq_id == msg_r.seq_id) && (pend_r.src_port == msg_r.src_port);
    flags.mask = (slot == SLOT_W'(32)) ? '1 : MASK_W'((33'd1 << slot) - 33'd1);
  end

  always_ff @(posedge i_clk) begin
    if (phase_r == PHASE_COMPARE) begin
      flags_r <= flags;
    end
  end

  // Rules in order, per message type
  assign learn_now = flags_r.is_sync && flags_r.domain_ok && !flags_r.master_known;

  assign sync_ok = flags_r.is_sync && flags_r.domain_ok
      && (!flags_r.master_known || flags_r.master_match)
      && msg_r.sof_ok && !flags_r.duplicate && !flags_r.stale;

  assign fup_ok = flags_r.is_fup && flags_r.domain_ok && flags_r.master_known && flags_r.master_match
      && !flags_r.duplicate && !flags_r.stale && flags_r.pend_match;

  assign resp_ok = flags_r.is_resp && flags_r.domain_ok && flags_r.master_known && flags_r.master_match
      && flags_r.own_match && !flags_r.duplicate && !flags_r.stale
      && (i_dreq_state == DREQ_TIMED) && (msg_r.seq_id == i_dreq_seq);

  always_comb begin
    if (flags_r.is_fup) begin
      bus_epoch_ok = (pend_r.sof_epoch == i_epoch);
    end else begin
      bus_epoch_ok = (msg_r.sof_epoch == i_epoch);
    end
  end

  // Counter pulses of the decision
  always_comb begin
    cnt_next = '0;
    if (!flags_r.domain_ok) begin
      cnt_next[ECNT_DOMAIN] = 1'b1;
    end else if (flags_r.is_sync ? (flags_r.master_known && !flags_r.master_match)
                                 : (!flags_r.master_known || !flags_r.master_match)) begin
      cnt_next[ECNT_MASTER] = 1'b1;
    end else if (flags_r.is_sync && !msg_r.sof_ok) begin
      cnt_next[ECNT_SOF_BAD] = 1'b1;
    end else if (flags_r.is_resp && !flags_r.own_match) begin
      cnt_next[ECNT_RESP_PORT] = 1'b1;
    end else if (flags_r.duplicate) begin
      cnt_next[ECNT_DUPLICATE] = 1'b1;
    end else if (flags_r.stale) begin
      cnt_next[ECNT_STALE] = 1'b1;
    end else if (flags_r.is_sync) begin
      cnt_next[ECNT_SYNC] = 1'b1;
      cnt_next[ECNT_SYNC_NO_FUP] = pend_valid_r;
      cnt_next[ECNT_EPOCH_SYNC] = !msg_r.two_step && !bus_epoch_ok;
    end else if (flags_r.is_fup) begin
      cnt_next[ECNT_FUP_NO_SYNC] = !flags_r.pend_match;
      cnt_next[ECNT_FOLLOW_UP]   = flags_r.pend_match;
      cnt_next[ECNT_EPOCH_SYNC]  = flags_r.pend_match && !bus_epoch_ok;
    end else begin
      cnt_next[ECNT_RESP_UNKNOWN] = !resp_ok;
      cnt_next[ECNT_DELAY_RESP]   = resp_ok;
    end
  end

  // Operation of the decision
  always_comb begin
    op_next = '0;
    op_next_valid = 1'b0;
    if (sync_ok && !msg_r.two_step) begin
      op_next_valid = bus_epoch_ok;
      op_next.resp = 1'b0;
      op_next.base = '{sec: msg_r.body_sec, ns: msg_r.body_ns, subns: '0};
      op_next.corr_a = msg_r.correction;
      op_next.corr_b = '0;
      op_next.ref_ts = msg_r.sof;
      op_next.ref_epoch = msg_r.sof_epoch;
      op_next.seq_id = msg_r.seq_id;
      op_next.log_interval = msg_r.log_interval;
    end else if (fup_ok) begin
      op_next_valid = bus_epoch_ok;
      op_next.resp = 1'b0;
      op_next.base = '{sec: msg_r.body_sec, ns: msg_r.body_ns, subns: '0};
      op_next.corr_a = pend_r.correction;
      op_next.corr_b = msg_r.correction;
      op_next.ref_ts = pend_r.sof;
      op_next.ref_epoch = pend_r.sof_epoch;
      op_next.seq_id = pend_r.seq_id;
      op_next.log_interval = pend_r.log_interval;
    end else if (resp_ok) begin
      op_next_valid = 1'b1;
      op_next.resp = 1'b1;
      op_next.base = '{sec: msg_r.body_sec, ns: msg_r.body_ns, subns: '0};
      op_next.corr_a = '0;
      op_next.corr_b = msg_r.correction;
      op_next.ref_ts = i_dreq_t3;
      op_next.ref_epoch = i_dreq_t3_epoch;
      op_next.seq_id = i_dreq_trigger;
      op_next.log_interval = '0;
    end
  end

  // Master learning
  always_comb begin
    learned_next = learned_r;
    learned_port_next = learned_port_r;
    if (i_clear) begin
      learned_next = 1'b0;
      learned_port_next = '0;
    end else if (deciding && learn_now) begin
      learned_next = 1'b1;
      learned_port_next = msg_r.src_port;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      learned_r <= 1'b0;
      learned_port_r <= '0;
    end else begin
      learned_r <= learned_next;
      learned_port_r <= learned_port_next;
    end
  end

  // Status copy of the master in use
  // It is built from the next learned state, so it changes in the same cycle as learned_r and follows a
  // change of learn or master_port one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sts_known_r <= 1'b0;
      sts_port_r  <= '0;
    end else begin
      sts_known_r <= !i_learn || learned_next;
      sts_port_r  <= i_learn ? learned_port_next : i_master_port;
    end
  end

  // Sequence history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sync_hist_valid_r <= 1'b0;
      sync_hist_r <= '0;
      fup_hist_valid_r <= 1'b0;
      fup_hist_r <= '0;
      resp_hist_valid_r <= 1'b0;
      resp_hist_r <= '0;
    end else if (deciding) begin
      if (sync_ok) begin
        sync_hist_valid_r <= 1'b1;
        sync_hist_r <= msg_r.seq_id;
      end
      if (fup_ok) begin
        fup_hist_valid_r <= 1'b1;
        fup_hist_r <= msg_r.seq_id;
      end
      if (resp_ok) begin
        resp_hist_valid_r <= 1'b1;
        resp_hist_r <= msg_r.seq_id;
      end
    end
  end

  // Pending Sync
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pend_valid_r <= 1'b0;
    end else if (deciding && sync_ok) begin
      pend_valid_r <= msg_r.two_step;
    end else if (deciding && fup_ok) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (deciding && sync_ok && msg_r.two_step) begin
      pend_r.src_port <= msg_r.src_port;
      pend_r.seq_id <= msg_r.seq_id;
      pend_r.correction <= msg_r.correction;
      pend_r.log_interval <= msg_r.log_interval;
      pend_r.sof <= msg_r.sof;
      pend_r.sof_epoch <= msg_r.sof_epoch;
    end
  end

  // Operation and counter pulses, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      op_valid_r <= 1'b0;
      cnt_r <= '0;
    end else begin
      op_valid_r <= deciding && op_next_valid;
      cnt_r <= deciding ? cnt_next : '0;
    end
  end

  // The load leaves out the clear, which only op_valid_r needs. With it, the clear's wide fanout set the
  // engine's worst path, into the enables of this register.
  always_ff @(posedge i_clk) begin
    if (phase_r == PHASE_DECIDE && op_next_valid) begin
      op_r <= op_next;
    end
  end

  assign o_op_valid = op_valid_r;
  assign o_op = op_r;
  assign o_cnt = cnt_r;

  // To the scheduler, in the decision cycle
  assign o_sync_accept = deciding && sync_ok;
  assign o_sync_mask = flags_r.mask;
  assign o_last_sync_seq = sync_hist_r;
  assign o_resp_accept = deciding && resp_ok;

  // Status
  assign o_master_known = sts_known_r;
  assign o_master_learned = learned_r;
  assign o_master_port = sts_port_r;
  assign o_sync_pending = pend_valid_r;

`ifndef SYNTHESIS
  // One message in flight: the queue is popped only outside the compare phase
  a_pop_phase :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_queue_pop |-> phase_r != PHASE_COMPARE);

  // A compare phase is always followed by its decision unless cleared
  a_compare_decide :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && phase_r == PHASE_COMPARE && !i_clear |=> phase_r == PHASE_DECIDE);

  // The status copy equals the master in use once the configuration has held for a cycle
  a_status_master :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && $stable(
      i_learn
  ) && $stable(
      i_master_port
  ) |-> o_master_known == master_known && o_master_port == master_use);

  // An accepted Delay_Resp only ever meets a request waiting for it
  a_resp_timed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_resp_accept |-> i_dreq_state == DREQ_TIMED);

  // At most one outcome counter per decision, apart from the side counts of an accepted Sync
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(
      cnt_next & ~((N_ECNT'(1) << ECNT_SYNC_NO_FUP) | (N_ECNT'(1) << ECNT_EPOCH_SYNC))
  ));
`endif

endmodule
