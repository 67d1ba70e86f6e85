// PTP parser of the timing receive stream.
// We hold each beat back by one beat, so that when the first beat is written out the second is at hand and the
// header walk knows where the PTP header starts. That offset is always 2 modulo 4, so each beat is rotated by one
// of four lane amounts and written into a 64-byte window that starts 8 bytes ahead of the PTP header. The frame is
// judged three cycles after its last beat from the window, its length and its headers, and a Sync, Follow_Up,
// Delay_Resp or peer delay message goes out as a descriptor with the SOF report that the timing receive unit gave
// for the frame.
module lh_ptp_parse
  import lh_pkg::*;
  import lh_parse_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // The parser has no use for the time
    /* verilator lint_off UNUSEDSIGNAL */
    input  tod_bus_t                  i_tod,
    /* verilator lint_on UNUSEDSIGNAL */
    input  parse_cfg_t                i_cfg,
    input  logic                      i_rx_tvalid,
    input  logic       [STREAM_W-1:0] i_rx_tdata,
    input  logic       [  KEEP_W-1:0] i_rx_tkeep,
    input  logic                      i_rx_tlast,
    input  logic                      i_rx_tuser,
    input  logic                      i_sof_info_valid,
    input  sof_info_t                 i_sof_info,
    output logic                      o_msg_valid,
    output ptp_msg_t                  o_msg,
    output parse_sts_t                o_sts
);

  // Beat index and frame length. Lengths past 8,191 beats stop counting, far above any PTP frame.
  localparam int BEAT_IDX_W = 13;
  localparam logic [BEAT_IDX_W-1:0] BEAT_IDX_MAX = '1;
  localparam int LANE_IDX_W = $clog2(KEEP_W);
  localparam int LEN_W = BEAT_IDX_W + LANE_IDX_W + 1;

  // The timing receive unit reports a frame's SOF three cycles after its first beat
  localparam int AGE_W = 3;
  localparam logic [AGE_W-1:0] SOF_AGE = AGE_W'(3);
  localparam logic [AGE_W-1:0] AGE_OLD = AGE_W'(4);

  // Capture window, byte offsets from the UDP header (8 bytes ahead of the PTP header)
  localparam int WINDOW_WORDS = 4;
  localparam int WINDOW_BYTES = WINDOW_WORDS * KEEP_W;
  localparam int PTP_AT = 8;
  localparam int W_UDP_DPORT = 2;
  localparam int W_TYPE = PTP_AT + 0;
  localparam int W_VERSION = PTP_AT + 1;
  localparam int W_LENGTH = PTP_AT + 2;
  localparam int W_DOMAIN = PTP_AT + 4;
  localparam int W_FLAGS = PTP_AT + 6;
  localparam int W_CORRECTION = PTP_AT + 8;
  localparam int W_SRC_PORT = PTP_AT + 20;
  localparam int W_SEQ_ID = PTP_AT + 30;
  localparam int W_LOG_INTERVAL = PTP_AT + 33;
  localparam int W_BODY_SEC = PTP_AT + 34;
  localparam int W_BODY_NS = PTP_AT + 40;
  localparam int W_REQ_PORT = PTP_AT + 44;
  localparam int W_END = PTP_AT + 54;

  // Window bytes that hold a field
  function automatic logic [WINDOW_BYTES-1:0] used_bytes();
    logic [WINDOW_BYTES-1:0] used;
    used = '0;
    used[W_UDP_DPORT+:2] = '1;
    used[W_TYPE+:5] = '1;
    used[W_FLAGS+:10] = '1;
    used[W_SRC_PORT+:12] = '1;
    used[W_LOG_INTERVAL+:(W_END-W_LOG_INTERVAL)] = '1;
    return used;
  endfunction
  localparam logic [WINDOW_BYTES-1:0] WINDOW_USED = used_bytes();

  // Message lengths and UDP ports
  localparam int PTP_HDR_BYTES = 34;
  localparam logic [15:0] LEN_SYNC = 16'd44;
  localparam logic [15:0] LEN_LONG = 16'd54;
  localparam logic [15:0] PORT_EVENT = 16'd319;
  localparam logic [15:0] PORT_GENERAL = 16'd320;
  localparam logic [3:0] VERSION_2 = 4'd2;

  function automatic logic [LANE_IDX_W:0] keep_bytes(input logic [KEEP_W-1:0] keep);
    logic [LANE_IDX_W:0] count;
    count = '0;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      if (keep[lane]) begin
        count = (LANE_IDX_W + 1)'(lane + 1);
      end
    end
    return count;
  endfunction

  // Input framing
  logic                                   in_frame_r;
  logic                                   first_beat;
  logic     [  BEAT_IDX_W-1:0]            next_idx_r;
  logic     [  BEAT_IDX_W-1:0]            beat_idx;

  // SOF report of the frame in progress
  logic     [       AGE_W-1:0]            age_r;
  logic                                   sof_own;
  logic                                   sof_have_r;
  ts_t                                    sof_time_r;
  logic     [             3:0]            sof_epoch_r;
  logic                                   sof_ok_r;
  // The frame tag is not needed, the report's cycle ties it to its frame
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [       TAG_W-1:0]            unused_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Input stage
  logic                                   rx_valid_r;
  logic                                   rx_last_r;
  logic                                   rx_user_r;
  logic                                   rx_got_sof_r;
  logic     [  BEAT_IDX_W-1:0]            rx_idx_r;
  logic     [    STREAM_W-1:0]            rx_data_r;
  logic     [      KEEP_W-1:0]            rx_keep_r;

  // Held beat, written into the window when the next beat comes or, for a last beat, in the next cycle
  logic                                   held_valid_r;
  logic                                   held_last_r;
  logic                                   held_user_r;
  logic                                   held_got_sof_r;
  logic     [  BEAT_IDX_W-1:0]            held_idx_r;
  logic     [    STREAM_W-1:0]            held_data_r;
  logic     [       LEN_W-1:0]            held_len_r;
  logic                                   write_beat;
  logic                                   head_beat;

  // Headers
  hdr_t                                   head_hdr;
  hdr_t                                   hdr_r;
  logic     [      BASE_W-1:0]            base_use;
  logic     [             2:0]            base_beat;
  logic     [             1:0]            base_lane;
  logic     [  WINDOW_WORDS:0]            word_hit;

  // Window
  logic     [WINDOW_BYTES-1:0][      7:0] window_r;

  // Decision
  logic                                   judge_valid_r;
  logic                                   judge_user_r;
  logic                                   judge_got_sof_r;
  logic     [       LEN_W-1:0]            judge_len_r;
  logic     [       LEN_W-1:0]            ptp_start;
  logic     [             3:0]            msg_type;
  logic     [             3:0]            version;
  logic     [            15:0]            msg_len;
  logic     [            15:0]            udp_port;
  logic     [            31:0]            body_ns;
  logic     [            15:0]            type_len;
  logic                                   long_type;
  logic                                   pdelay_type;
  logic                                   req_port_type;
  logic                                   ns_checked;
  logic                                   short_headers;
  logic                                   short_ptp_header;
  logic                                   short_message;
  logic                                   xport_on;
  logic                                   port_ok;
  outcome_e                               outcome;
  logic                                   accept;
  logic                                   drop;

  // Outputs
  logic                                   msg_valid_r;
  ptp_msg_t                               msg_r;
  logic                                   outcome_valid_r;
  outcome_e                               outcome_r;
  logic                                   drop_r;
  logic     [       CNT_W-1:0]            frames;
  logic     [  N_OUTCOMES-1:0][CNT_W-1:0] counts;

  // Input framing
  assign first_beat = i_rx_tvalid && !in_frame_r;
  assign beat_idx   = first_beat ? '0 : next_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      next_idx_r <= '0;
    end else if (i_rx_tvalid) begin
      in_frame_r <= !i_rx_tlast;
      next_idx_r <= (beat_idx == BEAT_IDX_MAX) ? beat_idx : beat_idx + 1'b1;
    end
  end

  // SOF report. A report belongs to the latest frame only when that frame began exactly three cycles
  // earlier. The reports of shorter frames come after their last beat and are not needed, since no
  // frame under four beats can hold a message we pass on.
  assign sof_own = i_sof_info_valid && age_r == SOF_AGE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= AGE_OLD;
      sof_have_r <= 1'b0;
    end else begin
      if (first_beat) begin
        age_r <= AGE_W'(1);
      end else if (age_r != AGE_OLD) begin
        age_r <= age_r + 1'b1;
      end
      if (first_beat) begin
        sof_have_r <= 1'b0;
      end else if (sof_own) begin
        sof_have_r <= 1'b1;
      end
    end
  end

  // The next frame's report comes four cycles after this frame's last beat at the earliest, so the
  // copy still holds this frame's report when the frame is judged.
  always_ff @(posedge i_clk) begin
    if (sof_own) begin
      sof_time_r  <= i_sof_info.sof;
      sof_epoch_r <= i_sof_info.epoch;
      sof_ok_r    <= i_sof_info.ok;
    end
  end

  assign unused_tag = i_sof_info.tag;

  // Input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_valid_r <= 1'b0;
      rx_last_r  <= 1'b0;
    end else begin
      rx_valid_r <= i_rx_tvalid;
      rx_last_r  <= i_rx_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    rx_user_r <= i_rx_tuser;
    rx_got_sof_r <= !first_beat && (sof_have_r || sof_own);
    rx_idx_r <= beat_idx;
    rx_data_r <= i_rx_tdata;
    rx_keep_r <= i_rx_tkeep;
  end

  // Held beat
  assign write_beat = held_valid_r && (held_last_r || rx_valid_r);
  assign head_beat  = held_idx_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      held_last_r  <= 1'b0;
    end else if (rx_valid_r) begin
      held_valid_r <= 1'b1;
      held_last_r  <= rx_last_r;
    end else if (write_beat) begin
      held_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rx_valid_r) begin
      held_user_r <= rx_user_r;
      held_got_sof_r <= rx_got_sof_r;
      held_idx_r <= rx_idx_r;
      held_data_r <= rx_data_r;
      held_len_r <= {rx_idx_r, {LANE_IDX_W{1'b0}}} + LEN_W'(keep_bytes(rx_keep_r));
    end
  end

  // Header walk, in the cycle the first beat is written. A beat in the input stage that starts the
  // next frame stands in for a missing second beat, which the walk then never relies on.
  lh_ptp_parse_hdr u_hdr (
      .i_beat0(held_data_r),
      .i_beat1(rx_data_r),
      .o_hdr  (head_hdr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_r <= '0;
    end else if (write_beat && head_beat) begin
      hdr_r <= head_hdr;
    end
  end

  assign base_use  = head_beat ? head_hdr.base : hdr_r.base;
  assign base_beat = base_use[BASE_W-1:4];
  assign base_lane = base_use[3:2];

  // Window word k takes the beat at base_beat + k, and the lanes below the base lane of the beat after
  for (genvar word = 0; word <= WINDOW_WORDS; word++) begin : g_word_hit
    assign word_hit[word] = held_idx_r == BEAT_IDX_W'(base_beat) + BEAT_IDX_W'(word);
  end

  // Window bytes. The base is 2 modulo 4, so window byte j of a word comes from lane (j + 4 x base_lane + 2)
  // mod 16, of the word's own beat or, past lane 15, of the next beat.
  for (genvar index = 0; index < WINDOW_BYTES; index++) begin : g_window
    localparam int WORD = index / KEEP_W;
    localparam int POS = index % KEEP_W;

    if (WINDOW_USED[index]) begin : g_used
      logic [7:0] byte_in;
      logic       byte_hit;

      always_comb begin
        byte_in  = '0;
        byte_hit = 1'b0;
        for (int shift = 0; shift < 4; shift++) begin
          if (base_lane == 2'(shift)) begin
            byte_in  = held_data_r[8*((POS+4*shift+2)%KEEP_W)+:8];
            byte_hit = word_hit[WORD+(POS+4*shift+2)/KEEP_W];
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (write_beat && byte_hit) begin
          window_r[index] <= byte_in;
        end
      end
    end else begin : g_unused
      assign window_r[index] = '0;
    end
  end

  // Decision stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      judge_valid_r <= 1'b0;
    end else begin
      judge_valid_r <= write_beat && held_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_beat && held_last_r) begin
      judge_user_r <= held_user_r;
      judge_got_sof_r <= held_got_sof_r;
      judge_len_r <= held_len_r;
    end
  end

  assign msg_type = window_r[W_TYPE][3:0];
  assign version = window_r[W_VERSION][3:0];
  assign msg_len = {window_r[W_LENGTH], window_r[W_LENGTH+1]};
  assign udp_port = {window_r[W_UDP_DPORT], window_r[W_UDP_DPORT+1]};
  assign body_ns = {
    window_r[W_BODY_NS], window_r[W_BODY_NS+1], window_r[W_BODY_NS+2], window_r[W_BODY_NS+3]
  };

  // Message kinds
  assign pdelay_type = msg_type == PTP_PDELAY_REQ || msg_type == PTP_PDELAY_RESP ||
      msg_type == PTP_PDELAY_RESP_FU;
  assign long_type = msg_type == PTP_DELAY_RESP || pdelay_type;
  assign req_port_type = msg_type == PTP_DELAY_RESP || msg_type == PTP_PDELAY_RESP ||
      msg_type == PTP_PDELAY_RESP_FU;
  assign type_len = long_type ? LEN_LONG : LEN_SYNC;

  // A Pdelay_Req's ns are passed unchecked, because nothing uses its originTimestamp and 802.1AS peers send
  // those bytes as reserved
  assign ns_checked = msg_type != PTP_PDELAY_REQ;

  // Lengths against the frame
  assign ptp_start = LEN_W'(hdr_r.base) + LEN_W'(PTP_AT);
  assign short_headers = judge_len_r < LEN_W'(hdr_r.need);
  assign short_ptp_header = judge_len_r < ptp_start + LEN_W'(PTP_HDR_BYTES);
  assign short_message = judge_len_r < ptp_start + LEN_W'(msg_len) || msg_len < type_len;

  always_comb begin
    case (hdr_r.xport)
      XPORT_L2:   xport_on = i_cfg.l2_en;
      XPORT_IPV4: xport_on = i_cfg.ipv4_en;
      XPORT_IPV6: xport_on = i_cfg.ipv6_en;
      default:    xport_on = 1'b0;
    endcase
  end

  assign port_ok = hdr_r.xport == XPORT_L2 || udp_port == PORT_EVENT || udp_port == PORT_GENERAL;

  always_comb begin
    if (judge_user_r) begin
      outcome = OUT_MAC_ERR;
    end else if (hdr_r.kind == HDR_NONE || short_headers) begin
      outcome = OUT_NON_PTP;
    end else if (hdr_r.kind == HDR_FRAGMENT) begin
      outcome = OUT_FRAGMENT;
    end else if (hdr_r.kind == HDR_IPV6_EXT) begin
      outcome = OUT_IPV6_EXT;
    end else if (!xport_on || !port_ok) begin
      outcome = OUT_NON_PTP;
    end else if (short_ptp_header) begin
      outcome = OUT_TRUNCATED;
    end else if (version != VERSION_2) begin
      outcome = OUT_VERSION;
    end else begin
      case (msg_type)
        PTP_ANNOUNCE: outcome = OUT_ANNOUNCE;
        PTP_SIGNALING: outcome = OUT_SIGNALING;
        PTP_MANAGEMENT: outcome = OUT_MANAGEMENT;
        PTP_SYNC, PTP_FOLLOW_UP, PTP_DELAY_RESP, PTP_PDELAY_REQ, PTP_PDELAY_RESP, PTP_PDELAY_RESP_FU: begin
          if (short_message) begin
            outcome = OUT_TRUNCATED;
          end else if (ns_checked && body_ns >= NS_PER_SEC) begin
            outcome = OUT_BAD_NS;
          end else if (pdelay_type) begin
            outcome = OUT_PDELAY;
          end else if (msg_type == PTP_SYNC) begin
            outcome = OUT_SYNC;
          end else if (msg_type == PTP_FOLLOW_UP) begin
            outcome = OUT_FOLLOW_UP;
          end else begin
            outcome = OUT_DELAY_RESP;
          end
        end
        default: outcome = OUT_OTHER_TYPE;
      endcase
    end
  end

  assign accept = outcome == OUT_SYNC || outcome == OUT_FOLLOW_UP || outcome == OUT_DELAY_RESP ||
      outcome == OUT_PDELAY;

  always_comb begin
    case (outcome)
      OUT_MAC_ERR, OUT_FRAGMENT, OUT_IPV6_EXT, OUT_TRUNCATED, OUT_VERSION, OUT_BAD_NS: drop = 1'b1;
      default: drop = 1'b0;
    endcase
  end

  // Descriptor and outcome
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_valid_r <= 1'b0;
      outcome_valid_r <= 1'b0;
      outcome_r <= OUT_NON_PTP;
      drop_r <= 1'b0;
    end else begin
      msg_valid_r <= judge_valid_r && accept;
      outcome_valid_r <= judge_valid_r;
      outcome_r <= outcome;
      drop_r <= judge_valid_r && drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (judge_valid_r) begin
      msg_r.msg_type <= msg_type;
      msg_r.version <= version;
      msg_r.msg_len <= msg_len;
      msg_r.domain <= window_r[W_DOMAIN];
      msg_r.flags <= {window_r[W_FLAGS], window_r[W_FLAGS+1]};
      for (int index = 0; index < 8; index++) begin
        msg_r.correction[63-8*index-:8] <= window_r[W_CORRECTION+index];
      end
      for (int index = 0; index < 10; index++) begin
        msg_r.src_port[PORT_ID_W-1-8*index-:8] <= window_r[W_SRC_PORT+index];
        msg_r.req_port[PORT_ID_W-1-8*index-:8] <=
            req_port_type ? window_r[W_REQ_PORT+index] : 8'h00;
      end
      msg_r.seq_id <= {window_r[W_SEQ_ID], window_r[W_SEQ_ID+1]};
      msg_r.log_interval <= window_r[W_LOG_INTERVAL];
      for (int index = 0; index < 6; index++) begin
        msg_r.body_sec[47-8*index-:8] <= window_r[W_BODY_SEC+index];
      end
      msg_r.body_ns <= body_ns;
      msg_r.sof <= judge_got_sof_r ? sof_time_r : '0;
      msg_r.sof_epoch <= judge_got_sof_r ? sof_epoch_r : '0;
      msg_r.sof_ok <= judge_got_sof_r && sof_ok_r;
    end
  end

  assign o_msg_valid = msg_valid_r;
  assign o_msg = msg_r;

  // Counters
  lh_ptp_parse_cnt u_cnt (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (outcome_valid_r),
      .i_outcome(outcome_r),
      .o_frames (frames),
      .o_counts (counts)
  );

  assign o_sts.cnt_frames = frames;
  assign o_sts.cnt_sync = counts[OUT_SYNC];
  assign o_sts.cnt_follow_up = counts[OUT_FOLLOW_UP];
  assign o_sts.cnt_delay_resp = counts[OUT_DELAY_RESP];
  assign o_sts.cnt_mac_err = counts[OUT_MAC_ERR];
  assign o_sts.cnt_truncated = counts[OUT_TRUNCATED];
  assign o_sts.cnt_version = counts[OUT_VERSION];
  assign o_sts.cnt_bad_ns = counts[OUT_BAD_NS];
  assign o_sts.cnt_fragment = counts[OUT_FRAGMENT];
  assign o_sts.cnt_ipv6_ext = counts[OUT_IPV6_EXT];
  assign o_sts.cnt_non_ptp = counts[OUT_NON_PTP];
  assign o_sts.cnt_announce = counts[OUT_ANNOUNCE];
  assign o_sts.cnt_signaling = counts[OUT_SIGNALING];
  assign o_sts.cnt_management = counts[OUT_MANAGEMENT];
  assign o_sts.cnt_pdelay = counts[OUT_PDELAY];
  assign o_sts.cnt_other_type = counts[OUT_OTHER_TYPE];
  assign o_sts.evt_drop = drop_r;

`ifndef SYNTHESIS
  // A last beat is written out in the cycle after it is held, whatever the stream does
  a_last_written :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) held_valid_r && held_last_r |-> write_beat);
  a_last_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && rx_valid_r && rx_last_r |=> held_valid_r && held_last_r);

  // The four-lane rotation relies on every base being 2 modulo 4
  a_base_lane :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) write_beat |-> base_use[1:0] == 2'b10);

  // Every frame is judged exactly three cycles after its last beat
  a_judge_delay :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && i_rx_tvalid && i_rx_tlast ##1 i_rst_n [* 3] |-> judge_valid_r);
  a_judge_cause :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) judge_valid_r |-> $past(
      i_rx_tvalid && i_rx_tlast, 3
  ));

  // A passed message has four beats or more, so descriptors are at least four cycles apart
  a_msg_length :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      judge_valid_r && accept |-> judge_len_r >= LEN_W'(3 * KEEP_W + 1));
  a_msg_spacing :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_msg_valid |=> !o_msg_valid [* 3]);

  // Descriptors carry only supported, well-formed messages
  a_msg_fields :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_msg_valid |-> o_msg.version == VERSION_2 &&
      (o_msg.msg_type == PTP_SYNC || o_msg.msg_type == PTP_FOLLOW_UP ||
       o_msg.msg_type == PTP_DELAY_RESP || o_msg.msg_type == PTP_PDELAY_REQ ||
       o_msg.msg_type == PTP_PDELAY_RESP || o_msg.msg_type == PTP_PDELAY_RESP_FU) &&
      o_msg.msg_len >= LEN_SYNC);
  a_msg_ns :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_msg_valid && o_msg.msg_type != PTP_PDELAY_REQ |-> o_msg.body_ns < NS_PER_SEC);

  // Delay_Resp and peer delay messages are 54 bytes or more, and only the answers carry a requesting port
  a_msg_long :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_msg_valid && o_msg.msg_type != PTP_SYNC && o_msg.msg_type != PTP_FOLLOW_UP |->
      o_msg.msg_len >= LEN_LONG);
  a_req_port_zero :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_msg_valid && (o_msg.msg_type == PTP_SYNC || o_msg.msg_type == PTP_FOLLOW_UP ||
      o_msg.msg_type == PTP_PDELAY_REQ) |-> o_msg.req_port == '0);

  // Every peer delay descriptor is counted as one, and nothing else is
  a_pdelay_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      outcome_valid_r |-> (o_msg_valid && (o_msg.msg_type == PTP_PDELAY_REQ ||
      o_msg.msg_type == PTP_PDELAY_RESP || o_msg.msg_type == PTP_PDELAY_RESP_FU)) ==
      (outcome_r == OUT_PDELAY));

  // One outcome per judged frame, and a drop pulse only with a drop outcome
  a_outcome_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_msg_valid || drop_r |-> outcome_valid_r);
  a_msg_not_drop :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(o_msg_valid && drop_r));
`endif

endmodule
