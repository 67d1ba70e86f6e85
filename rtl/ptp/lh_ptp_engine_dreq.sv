// PTP engine Delay_Req scheduler.
// Every Nth accepted Sync arms a timer with a pseudo-random delay below the Sync interval. When the timer
// runs out the next request is due, which also ends the outstanding one as lost, and the request goes to
// the transmitter in the first cycle it is not busy. The outstanding request then follows the transmitter's
// reports until a Delay_Resp completes it, the transmitter abandons it, or it expires. The request keeps the port
// identity of its own cycle, which is the one its frame carries, for the Delay_Resp compare.
module lh_ptp_engine_dreq
  import lh_pkg::*;
  import lh_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [ 7:0] i_every,
    input logic [31:0] i_timeout,
    input logic [31:0] i_seed,

    input logic [PORT_ID_W-1:0] i_own_port,

    input logic                 i_sync_accept,
    input logic [         31:0] i_sync_mask,
    input logic [PTP_SEQ_W-1:0] i_last_sync_seq,
    input logic                 i_resp_accept,

    output logic                       o_dreq_req,
    input  logic                       i_dreq_busy,
    input  logic                       i_dreq_sent_valid,
    input  logic       [PTP_SEQ_W-1:0] i_dreq_sent_seq,
    input  logic                       i_dreq_done_valid,
    input  dreq_done_t                 i_dreq_done,

    output dreq_state_e                 o_state,
    output logic        [PTP_SEQ_W-1:0] o_seq,
    output ts_t                         o_t3,
    output logic        [          3:0] o_t3_epoch,
    output logic        [PTP_SEQ_W-1:0] o_trigger,
    output logic        [PORT_ID_W-1:0] o_resp_port,
    output logic                        o_due,
    output logic                        o_armed,

    output logic o_cnt_dreq,
    output logic o_cnt_lost,
    output logic o_cnt_abandoned
);

  localparam logic [31:0] LFSR_TAPS = 32'h8020_0003;

  // Schedule
  logic        [          7:0] sync_count_r;
  logic                        schedule_point;
  logic                        arm;
  logic                        armed_r;
  logic        [         31:0] timer_r;
  logic                        timer_out;
  logic        [         31:0] lfsr_r;
  logic        [         31:0] lfsr_next;
  logic        [         31:0] seed;
  logic                        due_r;

  // Outstanding request
  dreq_state_e                 state_r;
  logic        [PTP_SEQ_W-1:0] seq_r;
  ts_t                         t3_r;
  logic        [          3:0] t3_epoch_r;
  logic        [PTP_SEQ_W-1:0] trigger_r;
  logic        [PORT_ID_W-1:0] port_r;
  logic        [         31:0] age_r;
  logic                        request;
  logic                        done_match;
  logic                        abandon;
  logic                        timed;
  logic                        timeout_hit;
  logic                        expire;

  // Nth accepted Sync
  assign schedule_point = i_sync_accept && (i_every != '0) && (sync_count_r >= i_every - 8'd1);
  assign arm = schedule_point && !armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sync_count_r <= '0;
    end else if (schedule_point) begin
      sync_count_r <= '0;
    end else if (i_sync_accept && (i_every != '0)) begin
      sync_count_r <= sync_count_r + 8'd1;
    end
  end

  // Delay LFSR, stepped once per arming
  assign lfsr_next = (lfsr_r >> 1) ^ (lfsr_r[0] ? LFSR_TAPS : '0);
  assign seed = (i_seed == '0) ? LFSR_SEED_DEFAULT : i_seed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= LFSR_SEED_DEFAULT;
    end else if (i_clear) begin
      lfsr_r <= seed;
    end else if (arm) begin
      lfsr_r <= lfsr_next;
    end
  end

  // Delay timer
  assign timer_out = armed_r && (timer_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      armed_r <= 1'b0;
      timer_r <= '0;
    end else if (arm) begin
      armed_r <= 1'b1;
      timer_r <= lfsr_r & i_sync_mask;
    end else if (timer_out) begin
      armed_r <= 1'b0;
    end else if (armed_r) begin
      timer_r <= timer_r - 32'd1;
    end
  end

  // Due bit. A due time in the cycle of a request pulse is absorbed by that request.
  assign request = due_r && !i_dreq_busy && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      due_r <= 1'b0;
    end else begin
      due_r <= (due_r || timer_out) && !request;
    end
  end

  // Outcomes of the outstanding request
  assign done_match = i_dreq_done_valid && (state_r == DREQ_SENT) && (i_dreq_done.seq_id == seq_r);
  assign abandon = done_match && !i_dreq_done.ok;
  assign timed = done_match && i_dreq_done.ok;
  // Compared with at-least, so a timeout lowered below the age of the outstanding request ends it at once
  assign timeout_hit = (i_timeout != '0) && (age_r >= i_timeout);
  assign expire = (timer_out || timeout_hit) && (state_r != DREQ_IDLE) && !i_resp_accept && !abandon;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= DREQ_IDLE;
    end else if (request) begin
      state_r <= DREQ_ASKED;
    end else if (expire || abandon || i_resp_accept) begin
      state_r <= DREQ_IDLE;
    end else if (timed) begin
      state_r <= DREQ_TIMED;
    end else if (state_r == DREQ_ASKED && i_dreq_sent_valid) begin
      state_r <= DREQ_SENT;
    end
  end

  // Age of the outstanding request, 1 in the cycle after the request pulse
  // It holds at all-ones rather than wrapping, because a request can stay outstanding for longer than 2^32
  // cycles when the timeout is 0, and a timeout written later must still find it old.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      age_r <= '0;
    end else if (request) begin
      age_r <= 32'd1;
    end else if (state_r != DREQ_IDLE && age_r != '1) begin
      age_r <= age_r + 32'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      seq_r <= '0;
      t3_r <= '0;
      t3_epoch_r <= '0;
      trigger_r <= '0;
    end else begin
      if (request) begin
        trigger_r <= i_last_sync_seq;
      end
      if (state_r == DREQ_ASKED && i_dreq_sent_valid) begin
        seq_r <= i_dreq_sent_seq;
      end
      if (timed) begin
        t3_r <= i_dreq_done.t3;
        t3_epoch_r <= i_dreq_done.epoch;
      end
    end
  end

  // Port identity of the request
  // It must be the value of the request cycle, in which the transmitter copies its frame registers, so that a
  // later write of the identity registers cannot turn away the answer to this request. We load it in every idle
  // cycle rather than on the request pulse, which would add 80 loads to the unregistered o_dreq_req path. No
  // reset, because it is only read while a request is outstanding.
  always_ff @(posedge i_clk) begin
    if (state_r == DREQ_IDLE) begin
      port_r <= i_own_port;
    end
  end

  assign o_resp_port = (state_r == DREQ_IDLE) ? i_own_port : port_r;

  // Counter pulses, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_cnt_dreq <= 1'b0;
      o_cnt_lost <= 1'b0;
      o_cnt_abandoned <= 1'b0;
    end else begin
      o_cnt_dreq <= request;
      o_cnt_lost <= expire;
      o_cnt_abandoned <= abandon;
    end
  end

  assign o_dreq_req = request;
  assign o_state = state_r;
  assign o_seq = seq_r;
  assign o_t3 = t3_r;
  assign o_t3_epoch = t3_epoch_r;
  assign o_trigger = trigger_r;
  assign o_due = due_r;
  assign o_armed = armed_r;

`ifndef SYNTHESIS
  // A request is due only with nothing outstanding, so at most one is ever outstanding
  a_due_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) due_r |-> state_r == DREQ_IDLE);

  // Requests only while the transmitter is free
  a_req_not_busy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_dreq_req |-> !i_dreq_busy);

  // A request ends exactly once
  a_one_end :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(
      {expire, abandon, i_resp_accept}
  ));

  // The LFSR never reaches the all-zero lockup state
  a_lfsr_nonzero :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) lfsr_r != '0);

  // A Delay_Resp is compared with the identity of the request cycle for as long as the request is outstanding
  a_request_port :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && request |=> o_resp_port == $past(i_own_port));

  a_port_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r != DREQ_IDLE |=> state_r == DREQ_IDLE || $stable(o_resp_port));

  // With nothing outstanding, the compare follows the registers
  a_idle_port :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r == DREQ_IDLE |-> o_resp_port == i_own_port);
`endif

endmodule
