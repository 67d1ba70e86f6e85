// Peer delay responder of the timing port.
// We keep up to two Pdelay_Req of our domain from other ports and answer the oldest one two-step: a Pdelay_Resp
// with its receive time t2, then, once the transmitter reports that frame's egress time t3 in the same step
// epoch, a Pdelay_Resp_Follow_Up with t3 and the request's correction plus the sub-nanosecond part of t3 - t2.
// The next request is answered only after the Follow_Up has been reported or given up, because the transmitter
// builds a Follow_Up from its copy of the last Pdelay_Resp it took.
module lh_ptp_pdelay_resp
  import lh_pkg::*;
  import lh_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [          7:0] i_domain,
    input logic [PORT_ID_W-1:0] i_own_port,

    input logic     i_req_valid,
    // Only some header fields and the receive time of a Pdelay_Req are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ptp_msg_t i_req,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       o_resp_valid,
    output tx_answer_t o_resp,
    input  logic       i_resp_ready,
    output logic       o_fup_valid,
    output tx_answer_t o_fup,
    input  logic       i_fup_ready,

    input logic     i_done_valid,
    input tx_done_t i_done,

    output logic [       1:0] o_waiting,
    output logic [N_PCNT-1:0] o_cnt_pulse
);

  localparam int DEPTH = 2;
  localparam int HALF_W = 32;
  localparam int DIFF_W = SUBNS_W + 1;
  localparam int EPOCH_W = 4;

  typedef enum logic [2:0] {
    ANS_IDLE     = 3'd0,
    ANS_RESP     = 3'd1,
    ANS_RESP_OUT = 3'd2,
    ANS_SUM_LOW  = 3'd3,
    ANS_SUM_HIGH = 3'd4,
    ANS_FUP      = 3'd5,
    ANS_FUP_OUT  = 3'd6
  } answer_state_e;

  typedef struct packed {
    logic [PTP_SEQ_W-1:0] seq_id;
    logic [PORT_ID_W-1:0] port;
    ival_t                correction;
    ts_t                  t2;
    logic [EPOCH_W-1:0]   t2_epoch;
  } request_t;

  // Intake
  logic                       own_domain;
  logic                       looped;
  logic                       full;
  logic                       refuse_domain;
  logic                       refuse_loop;
  logic                       refuse_sof;
  logic                       refuse_full;
  logic                       take;
  request_t                   incoming;

  // Waiting requests, the oldest in slot 0
  request_t                   slot_r           [DEPTH];
  request_t                   slot_nxt         [DEPTH];
  logic          [ DEPTH-1:0] slot_valid_r;
  logic          [ DEPTH-1:0] slot_valid_nxt;
  request_t                   head;

  // Answer
  answer_state_e              state_r;
  answer_state_e              state_nxt;
  logic                       resp_valid_r;
  logic                       fup_valid_r;
  logic                       resp_report;
  logic                       resp_sent;
  logic                       same_epoch;
  logic                       no_fup;
  logic                       fup_report;
  logic                       finish;
  ts_t                        t3_r;

  // Follow_Up correction, in two 32-bit halves
  logic          [DIFF_W-1:0] subns_diff;
  logic          [  HALF_W:0] low_sum;
  logic          [HALF_W-1:0] low_sum_r;
  logic                       low_carry_r;
  logic                       diff_negative_r;
  logic          [HALF_W-1:0] high_up_r;
  logic          [HALF_W-1:0] high_down_r;
  logic          [HALF_W-1:0] high_sum;
  ival_t                      fup_correction_r;

  logic          [N_PCNT-1:0] cnt_nxt;

  // Intake checks, in order
  assign own_domain = i_req.domain == i_domain;
  assign looped = i_req.src_port == i_own_port;
  assign full = slot_valid_r[DEPTH-1];

  assign refuse_domain = i_req_valid && !own_domain;
  assign refuse_loop = i_req_valid && own_domain && looped;
  assign refuse_sof = i_req_valid && own_domain && !looped && !i_req.sof_ok;
  assign refuse_full = i_req_valid && own_domain && !looped && i_req.sof_ok && full;
  assign take = i_req_valid && own_domain && !looped && i_req.sof_ok && !full;

  always_comb begin
    incoming.seq_id = i_req.seq_id;
    incoming.port = i_req.src_port;
    incoming.correction = i_req.correction;
    incoming.t2 = i_req.sof;
    incoming.t2_epoch = i_req.sof_epoch;
  end

  // Reports of the frame in hand
  assign head = slot_r[0];
  assign resp_report = (state_r == ANS_RESP_OUT) && i_done_valid && (i_done.kind == TX_PDELAY_RESP);
  assign resp_sent = resp_report && i_done.ok;
  assign same_epoch = i_done.epoch == head.t2_epoch;
  assign no_fup = resp_report && !(i_done.ok && same_epoch);
  assign fup_report = (state_r == ANS_FUP_OUT) && i_done_valid && (i_done.kind == TX_PDELAY_FUP);
  assign finish = no_fup || fup_report;

  // Queue, popped before the push
  always_comb begin
    slot_nxt = slot_r;
    slot_valid_nxt = slot_valid_r;

    if (finish) begin
      slot_nxt[0] = slot_r[1];
      slot_valid_nxt = {1'b0, slot_valid_r[1]};
    end

    if (take) begin
      if (slot_valid_nxt[0]) begin
        slot_nxt[1] = incoming;
        slot_valid_nxt[1] = 1'b1;
      end else begin
        slot_nxt[0] = incoming;
        slot_valid_nxt[0] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r <= slot_valid_nxt;
    end
  end

  // Request fields are read only behind their valid bit
  always_ff @(posedge i_clk) begin
    slot_r <= slot_nxt;
  end

  // Answer sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ANS_IDLE: begin
        if (slot_valid_r[0]) begin
          state_nxt = ANS_RESP;
        end
      end
      ANS_RESP: begin
        if (i_resp_ready) begin
          state_nxt = ANS_RESP_OUT;
        end
      end
      ANS_RESP_OUT: begin
        if (no_fup) begin
          state_nxt = ANS_IDLE;
        end else if (resp_sent) begin
          state_nxt = ANS_SUM_LOW;
        end
      end
      ANS_SUM_LOW: state_nxt = ANS_SUM_HIGH;
      ANS_SUM_HIGH: state_nxt = ANS_FUP;
      ANS_FUP: begin
        if (i_fup_ready) begin
          state_nxt = ANS_FUP_OUT;
        end
      end
      ANS_FUP_OUT: begin
        if (fup_report) begin
          state_nxt = ANS_IDLE;
        end
      end
      default: state_nxt = ANS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= ANS_IDLE;
      resp_valid_r <= 1'b0;
      fup_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      resp_valid_r <= state_nxt == ANS_RESP;
      fup_valid_r <= state_nxt == ANS_FUP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (resp_sent) begin
      t3_r <= i_done.egress;
    end
  end

  // Follow_Up correction, with the subns difference sign-extended
  assign subns_diff = {1'b0, t3_r.subns} - {1'b0, head.t2.subns};
  assign low_sum = {1'b0, head.correction[HALF_W-1:0]} + {1'b0, {(HALF_W - DIFF_W) {subns_diff[DIFF_W-1]}}, subns_diff};

  // Upper half: one more for a carry, one less for a negative difference, picked from sums made beside the lower half
  always_comb begin
    if (low_carry_r && !diff_negative_r) begin
      high_sum = high_up_r;
    end else if (!low_carry_r && diff_negative_r) begin
      high_sum = high_down_r;
    end else begin
      high_sum = head.correction[2*HALF_W-1:HALF_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ANS_SUM_LOW) begin
      low_sum_r <= low_sum[HALF_W-1:0];
      low_carry_r <= low_sum[HALF_W];
      diff_negative_r <= subns_diff[DIFF_W-1];
      high_up_r <= head.correction[2*HALF_W-1:HALF_W] + 1'b1;
      high_down_r <= head.correction[2*HALF_W-1:HALF_W] - 1'b1;
    end
    if (state_r == ANS_SUM_HIGH) begin
      fup_correction_r <= {high_sum, low_sum_r};
    end
  end

  // Counter pulses, registered
  always_comb begin
    cnt_nxt = '0;
    cnt_nxt[PCNT_DOMAIN] = refuse_domain;
    cnt_nxt[PCNT_RQ_LOOP] = refuse_loop;
    cnt_nxt[PCNT_RQ_SOF_BAD] = refuse_sof;
    cnt_nxt[PCNT_RQ_FULL] = refuse_full;
    cnt_nxt[PCNT_RQ_ANSWER] = take;
    cnt_nxt[PCNT_RESP_SENT] = resp_sent;
    cnt_nxt[PCNT_NO_FUP] = no_fup;
    cnt_nxt[PCNT_FUP_SENT] = fup_report && i_done.ok;
    cnt_nxt[PCNT_FUP_ABANDONED] = fup_report && !i_done.ok;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_cnt_pulse <= '0;
    end else begin
      o_cnt_pulse <= cnt_nxt;
    end
  end

  // Outputs
  assign o_resp_valid = resp_valid_r;
  assign o_fup_valid = fup_valid_r;
  assign o_waiting = {slot_valid_r[1], slot_valid_r[0] && !slot_valid_r[1]};

  always_comb begin
    o_resp.seq_id = head.seq_id;
    o_resp.req_port = head.port;
    o_resp.body_sec = head.t2.sec;
    o_resp.body_ns = head.t2.ns;
    o_resp.correction = '0;

    o_fup.seq_id = head.seq_id;
    o_fup.req_port = head.port;
    o_fup.body_sec = t3_r.sec;
    o_fup.body_ns = t3_r.ns;
    o_fup.correction = fup_correction_r;
  end

`ifndef SYNTHESIS
  // Answer history of the head request
  logic head_resp_taken_r;
  logic head_resp_ok_r;
  logic head_fup_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || finish) begin
      head_resp_taken_r <= 1'b0;
      head_resp_ok_r <= 1'b0;
      head_fup_taken_r <= 1'b0;
    end else begin
      if (o_resp_valid && i_resp_ready) begin
        head_resp_taken_r <= 1'b1;
      end
      if (resp_sent && same_epoch) begin
        head_resp_ok_r <= 1'b1;
      end
      if (o_fup_valid && i_fup_ready) begin
        head_fup_taken_r <= 1'b1;
      end
    end
  end

  // Slot 1 is filled only behind slot 0, so at most two wait
  a_queue_packed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) slot_valid_r[1] |-> slot_valid_r[0]);
  a_waiting_max :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_waiting <= 2'd2);

  // An answer is always for a waiting request
  a_answer_head :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) state_r != ANS_IDLE |-> slot_valid_r[0]);

  // Requests to the transmitter are held with their fields until taken, and never both at once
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
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(o_resp_valid && o_fup_valid));

  // One Pdelay_Resp per request, then at most one Follow_Up, only after an ok report in the same epoch
  a_resp_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_resp_valid |-> !head_resp_taken_r);
  a_fup_after_ok :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_fup_valid |-> head_resp_ok_r && head_resp_taken_r);
  a_fup_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_fup_valid |-> !head_fup_taken_r);
  a_finish_answered :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) finish |-> head_resp_taken_r);
  a_fup_report_taken :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) fup_report |-> head_fup_taken_r);

  // The transmitter reports the frame we had taken, with its sequenceId
  a_report_seq :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (resp_report || fup_report) |-> i_done.seq_id == head.seq_id);

  // Only Pdelay_Req descriptors come here
  a_req_type :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_req_valid |-> i_req.msg_type == PTP_PDELAY_REQ);
`endif

endmodule
