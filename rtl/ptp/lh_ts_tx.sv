// Timing port transmitter: Delay_Req, Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up, one frame at a time.
// While no frame is held we take the first waiting request in the order Follow_Up, our own request, Pdelay_Resp,
// and copy its fields and the frame registers. The frame is built in a fixed number of cycles and sent, and from
// the first beat's acceptance on we wait for the PCS sideband, whose bus time plus the lane offset and the
// transmit latency is the egress time. The outcome is reported once the last beat has gone and that time is
// known, or once the timeout has passed after the last beat without a sideband, and only then is the next
// request taken.
module lh_ts_tx
  import lh_pkg::*;
  import lh_tstx_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  tod_bus_t                    i_tod,
    input  logic        [         31:0] i_byte_time,
    input  tstx_cfg_t                   i_cfg,
    // A PTP restart leaves the transmitter alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        i_restart,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_dreq_req,
    output logic                        o_dreq_busy,
    output logic                        o_dreq_sent_valid,
    output logic        [PTP_SEQ_W-1:0] o_dreq_sent_seq,
    output logic                        o_dreq_done_valid,
    output dreq_done_t                  o_dreq_done,
    input  logic signed [          7:0] i_pd_log_interval,
    input  logic                        i_preq_valid,
    output logic                        o_preq_ready,
    input  logic                        i_resp_valid,
    input  tx_answer_t                  i_resp,
    output logic                        o_resp_ready,
    input  logic                        i_fup_valid,
    input  tx_answer_t                  i_fup,
    output logic                        o_fup_ready,
    output logic                        o_pd_sent_valid,
    output tx_kind_e                    o_pd_sent_kind,
    output logic        [PTP_SEQ_W-1:0] o_pd_sent_seq,
    output logic                        o_pd_done_valid,
    output tx_done_t                    o_pd_done,
    output logic                        o_tx_tvalid,
    input  logic                        i_tx_tready,
    output logic        [ STREAM_W-1:0] o_tx_tdata,
    output logic        [   KEEP_W-1:0] o_tx_tkeep,
    output logic                        o_tx_tlast,
    output logic                        o_tx_tuser,
    input  logic                        i_tx_sof_valid,
    input  logic        [   LANE_W-1:0] i_tx_sof_lane,
    output tstx_sts_t                   o_sts
);

  localparam int FRAME_W = TSTX_FRAME_BYTES * 8;
  localparam int BYTE_TIME_W = 32;
  localparam int LANE_SUM_W = LANE_W + BYTE_TIME_W + 2;
  localparam int ROUND_SHIFT = 8;
  localparam int LANE_HALF_W = LANE_W / 2;
  localparam int LANE_PARTS = 1 << LANE_HALF_W;
  localparam int LATENCY_W = 32;
  localparam int LANE_IVAL_W = LATENCY_W + 1;
  localparam logic [LANE_SUM_W-1:0] ROUND_HALF = LANE_SUM_W'(128);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_BUILD = 2'd1,
    ST_SEND  = 2'd2,
    ST_WAIT  = 2'd3
  } state_e;

  // Bus copy. The cycle after a reset reads time 0 in epoch 0.
  /* verilator lint_off UNUSEDSIGNAL */
  tod_bus_t                   tod_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       tod_live_r;
  ts_t                        bus_time;
  logic     [            3:0] bus_epoch;

  // Request choice
  logic                       fup_wanted;
  logic                       req_any;
  tx_kind_e                   pick_kind;
  logic     [  PTP_SEQ_W-1:0] pick_seq;
  logic                       take_open;
  logic                       fup_armed_r;

  // Request and frame
  state_e                     state_r;
  logic                       busy_r;
  logic                       req_take;
  logic                       dreq_take;
  logic     [  PTP_SEQ_W-1:0] next_seq_r;
  logic     [  PTP_SEQ_W-1:0] next_pd_seq_r;
  tx_kind_e                   kind_r;
  logic     [  PTP_SEQ_W-1:0] seq_r;
  logic                       start_r;
  logic                       dreq_sent_r;
  logic                       pd_sent_r;
  logic                       frame_ready;
  logic     [    FRAME_W-1:0] image;
  logic     [            3:0] image_beats;
  logic     [     KEEP_W-1:0] image_last_keep;
  logic     [    FRAME_W-1:0] frame_r;
  logic     [            3:0] beats_left_r;
  logic     [     KEEP_W-1:0] last_keep_r;
  logic                       first_beat_r;
  logic                       beat_taken;
  logic                       last_taken;
  logic     [           31:0] remain_r;

  // Sideband
  logic                       armed_r;
  logic                       window_open;
  logic                       sof_take;
  logic                       sof_stray;
  logic                       sof_seen_r;

  // t3 terms, following the registers
  logic     [BYTE_TIME_W-1:0] byte_time_r;
  logic     [BYTE_TIME_W+1:0] byte_time_3_r;
  logic     [  LATENCY_W-1:0] latency_r;
  logic     [           31:0] timeout_r;
  logic     [ LANE_SUM_W-1:0] low_term_r           [LANE_PARTS];
  logic     [ LANE_SUM_W-1:0] high_term_r          [LANE_PARTS];

  // t3 pipeline
  logic                       cap_valid_r;
  ts_t                        cap_time_r;
  logic     [            3:0] cap_epoch_r;
  logic     [     LANE_W-1:0] cap_lane_r;
  logic                       part_valid_r;
  ts_t                        part_time_r;
  logic     [ LANE_SUM_W-1:0] part_low_r;
  logic     [ LANE_SUM_W-1:0] part_high_r;
  logic                       sum_valid_r;
  ts_t                        sum_time_r;
  // The low bits of the lane sum are rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [ LANE_SUM_W-1:0] lane_sum_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [LANE_IVAL_W-1:0] lane_ival;
  logic                       ival_valid_r;
  ts_t                        ival_time_r;
  ival_t                      ival_r;
  logic     [            3:0] epoch_1_r;
  logic     [            3:0] epoch_2_r;
  logic     [            3:0] epoch_3_r;
  logic     [            3:0] epoch_4_r;
  logic     [            3:0] epoch_5_r;
  logic                       add_valid;
  ts_t                        add_ts;
  logic                       add_err;
  logic                       t3_valid_r;
  ts_t                        t3_r;
  logic     [            3:0] t3_epoch_r;
  logic                       t3_ok_r;

  // Outcome
  logic                       report_ok;
  logic                       report_abandon;
  logic                       dreq_done_r;
  logic                       pd_done_r;
  tx_done_t                   done_r;
  logic                       abandon_r;
  logic                       pd_abandon_r;

  // Counters
  logic     [      CNT_W-1:0] cnt_requests_r;
  logic     [      CNT_W-1:0] cnt_refused_r;
  logic     [      CNT_W-1:0] cnt_frames_r;
  logic     [      CNT_W-1:0] cnt_sidebands_r;
  logic     [      CNT_W-1:0] cnt_abandoned_r;
  logic     [      CNT_W-1:0] cnt_stray_r;
  logic     [      CNT_W-1:0] cnt_pd_req_frames_r;
  logic     [      CNT_W-1:0] cnt_pd_resp_frames_r;
  logic     [      CNT_W-1:0] cnt_pd_fup_frames_r;
  logic     [      CNT_W-1:0] cnt_pd_abandoned_r;
  logic                       refused_r;
  logic                       dreq_frame_r;
  logic                       preq_frame_r;
  logic                       resp_frame_r;
  logic                       fup_frame_r;
  logic                       sideband_r;
  logic                       stray_r;

  // Bus and register copies
  always_ff @(posedge i_clk) begin
    tod_r <= i_tod;
    byte_time_r <= i_byte_time;
    byte_time_3_r <= (BYTE_TIME_W + 2)'(byte_time_r) + (BYTE_TIME_W + 2)'({byte_time_r, 1'b0});
    latency_r <= i_cfg.tx_latency;
    timeout_r <= i_cfg.timeout;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_live_r <= 1'b0;
    end else begin
      tod_live_r <= 1'b1;
    end
  end

  assign bus_time  = tod_live_r ? tod_r.now : '0;
  assign bus_epoch = tod_live_r ? tod_r.epoch : '0;

  // Lane offset terms: lane[1:0] x byte time with the rounding half, and lane[3:2] x 4 x byte time
  always_ff @(posedge i_clk) begin
    low_term_r[0]  <= ROUND_HALF;
    low_term_r[1]  <= LANE_SUM_W'(byte_time_r) + ROUND_HALF;
    low_term_r[2]  <= LANE_SUM_W'({byte_time_r, 1'b0}) + ROUND_HALF;
    low_term_r[3]  <= LANE_SUM_W'(byte_time_3_r) + ROUND_HALF;
    high_term_r[0] <= '0;
    high_term_r[1] <= LANE_SUM_W'({byte_time_r, 2'b0});
    high_term_r[2] <= LANE_SUM_W'({byte_time_r, 3'b0});
    high_term_r[3] <= LANE_SUM_W'({byte_time_3_r, 2'b0});
  end

  // Request choice: Follow_Up, then our own request with Delay_Req before Pdelay_Req, then Pdelay_Resp. A
  // Follow_Up is only taken after an ok report of the Pdelay_Resp whose register copy it reuses. Nothing is
  // taken in reset, so no ready pulse goes out while the unit is held.
  assign fup_wanted = i_fup_valid && fup_armed_r;
  assign req_any = fup_wanted || i_dreq_req || i_preq_valid || i_resp_valid;
  assign take_open = !busy_r && i_rst_n;
  assign req_take = req_any && take_open;
  assign dreq_take = req_take && pick_kind == TX_DELAY_REQ;

  always_comb begin
    if (fup_wanted) begin
      pick_kind = TX_PDELAY_FUP;
    end else if (i_dreq_req) begin
      pick_kind = TX_DELAY_REQ;
    end else if (i_preq_valid) begin
      pick_kind = TX_PDELAY_REQ;
    end else begin
      pick_kind = TX_PDELAY_RESP;
    end
  end

  always_comb begin
    case (pick_kind)
      TX_PDELAY_FUP:  pick_seq = i_fup.seq_id;
      TX_PDELAY_RESP: pick_seq = i_resp.seq_id;
      TX_PDELAY_REQ:  pick_seq = next_pd_seq_r;
      default:        pick_seq = next_seq_r;
    endcase
  end

  // The ready pulses are written out rather than decoded from the choice, which fans out to the whole frame
  // copy, to keep them short from the valids
  assign o_fup_ready  = take_open && fup_wanted;
  assign o_preq_ready = take_open && i_preq_valid && !i_dreq_req && !fup_wanted;
  assign o_resp_ready = take_open && i_resp_valid && !i_preq_valid && !i_dreq_req && !fup_wanted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      next_seq_r <= '0;
      next_pd_seq_r <= '0;
      kind_r <= TX_DELAY_REQ;
      seq_r <= '0;
      start_r <= 1'b0;
      dreq_sent_r <= 1'b0;
      pd_sent_r <= 1'b0;
    end else begin
      start_r <= req_take;
      dreq_sent_r <= dreq_take;
      pd_sent_r <= req_take && pick_kind != TX_DELAY_REQ;
      if (req_take) begin
        busy_r <= 1'b1;
        kind_r <= pick_kind;
        seq_r  <= pick_seq;
      end else if (dreq_done_r || pd_done_r) begin
        busy_r <= 1'b0;
      end
      if (dreq_take) begin
        next_seq_r <= next_seq_r + 1'b1;
      end
      if (req_take && pick_kind == TX_PDELAY_REQ) begin
        next_pd_seq_r <= next_pd_seq_r + 1'b1;
      end
    end
  end

  // Follow_Up permission, from an ok Pdelay_Resp report until the next answer is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fup_armed_r <= 1'b0;
    end else if (req_take && (pick_kind == TX_PDELAY_FUP || pick_kind == TX_PDELAY_RESP)) begin
      fup_armed_r <= 1'b0;
    end else if (pd_done_r && done_r.kind == TX_PDELAY_RESP && done_r.ok) begin
      fup_armed_r <= 1'b1;
    end
  end

  assign o_dreq_busy = busy_r;
  assign o_dreq_sent_valid = dreq_sent_r;
  assign o_dreq_sent_seq = seq_r;
  assign o_pd_sent_valid = pd_sent_r;
  assign o_pd_sent_kind = kind_r;
  assign o_pd_sent_seq = seq_r;

  // Frame image
  lh_ts_tx_frame u_frame (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_load        (req_take),
      .i_kind        (pick_kind),
      .i_own_sec     (bus_time.sec),
      .i_own_ns      (bus_time.ns),
      .i_resp        (i_resp),
      .i_fup         (i_fup),
      .i_log_interval(i_pd_log_interval),
      .i_start       (start_r),
      .i_seq         (seq_r),
      .o_ready       (frame_ready),
      .o_image       (image),
      .o_beats       (image_beats),
      .o_last_keep   (image_last_keep)
  );

  // Transmit stream. The frame sits in a shift register whose low beat is the stream output.
  assign beat_taken = state_r == ST_SEND && i_tx_tready;
  assign last_taken = beat_taken && beats_left_r == 4'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      beats_left_r <= '0;
      first_beat_r <= 1'b0;
      remain_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (req_take) begin
            state_r <= ST_BUILD;
          end
        end
        ST_BUILD: begin
          if (frame_ready && !start_r) begin
            state_r <= ST_SEND;
            beats_left_r <= image_beats;
            first_beat_r <= 1'b1;
          end
        end
        ST_SEND: begin
          if (beat_taken) begin
            beats_left_r <= beats_left_r - 1'b1;
            first_beat_r <= 1'b0;
          end
          if (last_taken) begin
            state_r  <= ST_WAIT;
            remain_r <= timeout_r;
          end
        end
        ST_WAIT: begin
          if (report_ok || report_abandon) begin
            state_r <= ST_IDLE;
          end else if (remain_r != '0) begin
            remain_r <= remain_r - 1'b1;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_BUILD) begin
      frame_r <= image;
      last_keep_r <= image_last_keep;
    end else if (beat_taken) begin
      frame_r <= frame_r >> STREAM_W;
    end
  end

  assign o_tx_tvalid = (state_r == ST_SEND) && i_rst_n;
  assign o_tx_tdata = frame_r[STREAM_W-1:0];
  assign o_tx_tlast = beats_left_r == 4'd1;
  assign o_tx_tkeep = o_tx_tlast ? last_keep_r : '1;
  assign o_tx_tuser = 1'b0;

  // Sideband window: from the first beat's acceptance until the timeout after the last beat
  assign window_open = (armed_r || (beat_taken && first_beat_r)) && !(state_r == ST_WAIT && remain_r == '0);
  assign sof_take = i_tx_sof_valid && window_open;
  assign sof_stray = i_tx_sof_valid && !window_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      sof_seen_r <= 1'b0;
    end else begin
      if (sof_take || report_ok || report_abandon) begin
        armed_r <= 1'b0;
      end else if (beat_taken && first_beat_r) begin
        armed_r <= 1'b1;
      end
      if (sof_take) begin
        sof_seen_r <= 1'b1;
      end else if (report_ok) begin
        sof_seen_r <= 1'b0;
      end
    end
  end

  // t3: bus time of the sideband cycle, lane offset, transmit latency
  assign lane_ival = LANE_IVAL_W'(lane_sum_r[LANE_SUM_W-1:ROUND_SHIFT]) + LANE_IVAL_W'(latency_r);

  always_ff @(posedge i_clk) begin
    cap_time_r <= bus_time;
    cap_epoch_r <= bus_epoch;
    cap_lane_r <= i_tx_sof_lane;
    part_time_r <= cap_time_r;
    part_low_r <= low_term_r[cap_lane_r[LANE_HALF_W-1:0]];
    part_high_r <= high_term_r[cap_lane_r[LANE_W-1:LANE_HALF_W]];
    sum_time_r <= part_time_r;
    lane_sum_r <= part_low_r + part_high_r;
    ival_time_r <= sum_time_r;
    ival_r <= ival_t'({{(64 - LANE_IVAL_W) {1'b0}}, lane_ival});
    epoch_1_r <= cap_epoch_r;
    epoch_2_r <= epoch_1_r;
    epoch_3_r <= epoch_2_r;
    epoch_4_r <= epoch_3_r;
    epoch_5_r <= epoch_4_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r  <= 1'b0;
      part_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
      ival_valid_r <= 1'b0;
    end else begin
      cap_valid_r  <= sof_take;
      part_valid_r <= cap_valid_r;
      sum_valid_r  <= part_valid_r;
      ival_valid_r <= sum_valid_r;
    end
  end

  lh_ts_add u_t3_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ival_valid_r),
      .i_ts   (ival_time_r),
      .i_ival (ival_r),
      .o_valid(add_valid),
      .o_ts   (add_ts),
      .o_err  (add_err)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t3_valid_r <= 1'b0;
    end else if (add_valid) begin
      t3_valid_r <= 1'b1;
    end else if (report_ok) begin
      t3_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_valid) begin
      t3_r <= add_ts;
      t3_epoch_r <= epoch_5_r;
      t3_ok_r <= !add_err;
    end
  end

  // Outcome, after the last beat: t3, or nothing once the window has closed
  assign report_ok = state_r == ST_WAIT && t3_valid_r;
  assign report_abandon = state_r == ST_WAIT && !sof_seen_r && remain_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dreq_done_r <= 1'b0;
      pd_done_r <= 1'b0;
      abandon_r <= 1'b0;
      pd_abandon_r <= 1'b0;
      done_r <= '0;
    end else begin
      dreq_done_r <= (report_ok || report_abandon) && kind_r == TX_DELAY_REQ;
      pd_done_r <= (report_ok || report_abandon) && kind_r != TX_DELAY_REQ;
      abandon_r <= report_abandon && kind_r == TX_DELAY_REQ;
      pd_abandon_r <= report_abandon && kind_r != TX_DELAY_REQ;
      if (report_ok) begin
        done_r.kind <= kind_r;
        done_r.seq_id <= seq_r;
        done_r.egress <= t3_r;
        done_r.epoch <= t3_epoch_r;
        done_r.ok <= t3_ok_r;
      end else if (report_abandon) begin
        done_r.kind <= kind_r;
        done_r.seq_id <= seq_r;
        done_r.egress <= '0;
        done_r.epoch <= '0;
        done_r.ok <= 1'b0;
      end
    end
  end

  assign o_dreq_done_valid = dreq_done_r;
  assign o_dreq_done.seq_id = done_r.seq_id;
  assign o_dreq_done.t3 = done_r.egress;
  assign o_dreq_done.epoch = done_r.epoch;
  assign o_dreq_done.ok = done_r.ok;
  assign o_pd_done_valid = pd_done_r;
  assign o_pd_done = done_r;

  // Counters, from registered outcomes. The Delay_Req counters see Delay_Req frames only.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= 1'b0;
      dreq_frame_r <= 1'b0;
      preq_frame_r <= 1'b0;
      resp_frame_r <= 1'b0;
      fup_frame_r <= 1'b0;
      sideband_r <= 1'b0;
      stray_r <= 1'b0;
      cnt_requests_r <= '0;
      cnt_refused_r <= '0;
      cnt_frames_r <= '0;
      cnt_sidebands_r <= '0;
      cnt_abandoned_r <= '0;
      cnt_stray_r <= '0;
      cnt_pd_req_frames_r <= '0;
      cnt_pd_resp_frames_r <= '0;
      cnt_pd_fup_frames_r <= '0;
      cnt_pd_abandoned_r <= '0;
    end else begin
      refused_r <= i_dreq_req && !dreq_take;
      dreq_frame_r <= last_taken && kind_r == TX_DELAY_REQ;
      preq_frame_r <= last_taken && kind_r == TX_PDELAY_REQ;
      resp_frame_r <= last_taken && kind_r == TX_PDELAY_RESP;
      fup_frame_r <= last_taken && kind_r == TX_PDELAY_FUP;
      sideband_r <= sof_take && kind_r == TX_DELAY_REQ;
      stray_r <= sof_stray;
      if (dreq_sent_r) begin
        cnt_requests_r <= cnt_requests_r + 1'b1;
      end
      if (refused_r) begin
        cnt_refused_r <= cnt_refused_r + 1'b1;
      end
      if (dreq_frame_r) begin
        cnt_frames_r <= cnt_frames_r + 1'b1;
      end
      if (sideband_r) begin
        cnt_sidebands_r <= cnt_sidebands_r + 1'b1;
      end
      if (abandon_r) begin
        cnt_abandoned_r <= cnt_abandoned_r + 1'b1;
      end
      if (stray_r) begin
        cnt_stray_r <= cnt_stray_r + 1'b1;
      end
      if (preq_frame_r) begin
        cnt_pd_req_frames_r <= cnt_pd_req_frames_r + 1'b1;
      end
      if (resp_frame_r) begin
        cnt_pd_resp_frames_r <= cnt_pd_resp_frames_r + 1'b1;
      end
      if (fup_frame_r) begin
        cnt_pd_fup_frames_r <= cnt_pd_fup_frames_r + 1'b1;
      end
      if (pd_abandon_r) begin
        cnt_pd_abandoned_r <= cnt_pd_abandoned_r + 1'b1;
      end
    end
  end

  assign o_sts.busy = busy_r;
  assign o_sts.next_seq = next_seq_r;
  assign o_sts.cnt_requests = cnt_requests_r;
  assign o_sts.cnt_refused = cnt_refused_r;
  assign o_sts.cnt_frames = cnt_frames_r;
  assign o_sts.cnt_sidebands = cnt_sidebands_r;
  assign o_sts.cnt_abandoned = cnt_abandoned_r;
  assign o_sts.cnt_stray = cnt_stray_r;
  assign o_sts.evt_abandon = abandon_r;
  assign o_sts.next_pd_seq = next_pd_seq_r;
  assign o_sts.cnt_pd_req_frames = cnt_pd_req_frames_r;
  assign o_sts.cnt_pd_resp_frames = cnt_pd_resp_frames_r;
  assign o_sts.cnt_pd_fup_frames = cnt_pd_fup_frames_r;
  assign o_sts.cnt_pd_abandoned = cnt_pd_abandoned_r;

`ifndef SYNTHESIS
  // The t3 pipeline matches the epoch delay line
  if (TS_ADD_LAT != 2) begin : g_bad_latency
    $error("lh_ts_tx expects a two-cycle timestamp adder");
  end

  // AXI4-Stream: a beat that is not taken stays as it is
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_tx_tvalid && !i_tx_tready |=> o_tx_tvalid && $stable(
      o_tx_tdata
  ) && $stable(
      o_tx_tkeep
  ) && $stable(
      o_tx_tlast
  ));

  // Only the last beat may be partial, and it is never empty
  a_keep_full :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_tx_tvalid && !o_tx_tlast |-> o_tx_tkeep == '1);
  a_keep_some :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_tx_tvalid |-> o_tx_tkeep[0]);

  // One frame at a time: a request is taken only with no frame held, and beats belong to the frame held
  a_take_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) req_take |-> !busy_r && state_r == ST_IDLE);
  a_stream_busy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_tx_tvalid |-> busy_r && !o_dreq_done_valid && !o_pd_done_valid);
  a_one_sideband :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) sof_take |-> !sof_seen_r);

  // One announcement and one report per taken request, of its kind and with its sequenceId
  a_sent_after_take :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && req_take |=> busy_r && (o_dreq_sent_valid != o_pd_sent_valid) &&
      o_dreq_sent_valid == (kind_r == TX_DELAY_REQ));
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_dreq_done_valid || o_pd_done_valid |-> busy_r && !(o_dreq_done_valid && o_pd_done_valid));
  a_done_kind :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_dreq_done_valid || o_pd_done_valid |->
      o_dreq_done_valid == (kind_r == TX_DELAY_REQ) && done_r.kind == kind_r && done_r.seq_id == seq_r);
  a_done_ends :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_rst_n && busy_r |=> busy_r == !($past(
      o_dreq_done_valid
  ) || $past(
      o_pd_done_valid
  )));

  // Request order: Follow_Up, then our own with Delay_Req first, then Pdelay_Resp
  a_ready_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (!o_fup_ready || i_fup_valid) && (!o_preq_ready || i_preq_valid) && (!o_resp_ready || i_resp_valid));
  a_order_own :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_preq_ready || dreq_take |-> !fup_wanted && (o_preq_ready -> !i_dreq_req));
  a_order_resp :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_resp_ready |-> !fup_wanted && !i_dreq_req && !i_preq_valid);

  // A Follow_Up only after an ok report of a Pdelay_Resp, with no answer taken since
  a_fup_armed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_fup_ready |-> fup_armed_r);
  a_fup_arming :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && !fup_armed_r ##1 fup_armed_r |->
      $past(
      o_pd_done_valid && o_pd_done.kind == TX_PDELAY_RESP && o_pd_done.ok
  ));

  // A waiting answer keeps its fields. The engine withdraws waiting requests at a PTP restart, so a valid may
  // fall without its ready, and nothing here depends on a request before it is taken.
  a_resp_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && i_resp_valid && !o_resp_ready |=> !i_resp_valid || $stable(
      i_resp
  ));
  a_fup_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && i_fup_valid && !o_fup_ready |=> !i_fup_valid || $stable(
      i_fup
  ));

  // The first beat is valid a fixed time after the request, whatever the registers do
  localparam int FIRST_BEAT_CYCLES = 9;

  a_first_beat_fixed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      req_take |=> (!o_tx_tvalid && state_r == ST_BUILD) [* (FIRST_BEAT_CYCLES - 1)] ##1 o_tx_tvalid);

  // The lane offset and latency stay far below one second, so the adder never errs
  a_t3_add_ok :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) add_valid |-> !add_err);
`endif

endmodule
