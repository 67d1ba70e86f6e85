// Concurrent assertions of the lh_ts_tx proof, for simulation
module lh_ts_tx_sva #(
    parameter int FRAME_CFG_W  = 552,
    parameter int ANSWER_CFG_W = 336
) (
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input lh_tstx_pkg::tstx_cfg_t                         i_cfg,
    input logic                                           i_dreq_req,
    input logic                                           o_dreq_busy,
    input logic                                           o_dreq_sent_valid,
    input logic                   [lh_pkg::PTP_SEQ_W-1:0] o_dreq_sent_seq,
    input logic                                           o_dreq_done_valid,
    input lh_pkg::dreq_done_t                             o_dreq_done,
    input logic                                           i_preq_valid,
    input logic                                           o_preq_ready,
    input logic                                           i_resp_valid,
    input lh_pkg::tx_answer_t                             i_resp,
    input logic                                           o_resp_ready,
    input logic                                           i_fup_valid,
    input lh_pkg::tx_answer_t                             i_fup,
    input logic                                           o_fup_ready,
    input logic                                           o_pd_sent_valid,
    input lh_pkg::tx_kind_e                               o_pd_sent_kind,
    input logic                   [lh_pkg::PTP_SEQ_W-1:0] o_pd_sent_seq,
    input logic                                           o_pd_done_valid,
    input lh_pkg::tx_done_t                               o_pd_done,
    input logic                                           o_tx_tvalid,
    input logic                                           i_tx_tready,
    input logic                                           o_tx_tlast,
    input logic                                           i_tx_sof_valid,
    input lh_tstx_pkg::tstx_sts_t                         o_sts,
    input logic                   [                  1:0] state_r,
    input logic                                           start_r,
    input logic                   [                  3:0] beats_left_r,
    input logic                                           first_beat_r,
    input logic                   [                 31:0] remain_r,
    input logic                   [                 31:0] timeout_r,
    input logic                                           armed_r,
    input logic                                           sof_take,
    input logic                                           sof_seen_r,
    input logic                                           cap_valid_r,
    input logic                                           part_valid_r,
    input logic                                           sum_valid_r,
    input logic                                           ival_valid_r,
    input logic                                           add_stage_r,
    input logic                                           add_valid,
    input logic                                           t3_valid_r,
    input lh_pkg::tx_kind_e                               kind_r,
    input logic                   [lh_pkg::PTP_SEQ_W-1:0] seq_r,
    input logic                                           fup_armed_r,
    input logic                   [                  2:0] wait_r,
    input logic                   [      FRAME_CFG_W-1:0] frame_copy_r,
    input logic                   [     ANSWER_CFG_W-1:0] answer_copy_r,
    input lh_pkg::tx_kind_e                               frame_kind_r
);

  import lh_pkg::*;
  import lh_tstx_pkg::*;

  // Unit states
  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_BUILD = 2'd1;
  localparam logic [1:0] ST_SEND = 2'd2;
  localparam logic [1:0] ST_WAIT = 2'd3;

  // Checker phases of a request
  localparam logic [1:0] P_IDLE = 2'd0;
  localparam logic [1:0] P_BUILD = 2'd1;
  localparam logic [1:0] P_SEND = 2'd2;
  localparam logic [1:0] P_WAIT = 2'd3;

  // Bound terms in cycles
  localparam int BUILD_CYCLES = 9;
  localparam int SUM_WAIT = 6;
  localparam int MIN_BEATS = 4;
  localparam int MAX_BEATS = 8;
  localparam int REPORT_CYCLES = 8;
  localparam int FRAME_CYCLES = BUILD_CYCLES + MAX_BEATS - 1;
  localparam int T3_CYCLES = 7;
  localparam int WIDE_W = 34;

  // Frame registers, everything in the configuration but the latency and the timeout
  typedef struct packed {
    logic [1:0]           transport;
    logic                 vlan_en;
    logic [2:0]           vlan_pcp;
    logic [11:0]          vlan_vid;
    logic [47:0]          dst_mac;
    logic [47:0]          src_mac;
    logic [31:0]          src_ip4;
    logic [31:0]          dst_ip4;
    logic [127:0]         src_ip6;
    logic [127:0]         dst_ip6;
    logic [5:0]           dscp;
    logic [7:0]           hop_limit;
    logic [15:0]          udp_src_port;
    logic [PORT_ID_W-1:0] own_port;
    logic [7:0]           domain;
  } frame_cfg_t;

  // What a Follow_Up keeps of its Pdelay_Resp
  typedef struct packed {
    logic [1:0]           transport;
    logic                 vlan_en;
    logic [2:0]           vlan_pcp;
    logic [11:0]          vlan_vid;
    logic [47:0]          src_mac;
    logic [31:0]          src_ip4;
    logic [127:0]         src_ip6;
    logic [5:0]           dscp;
    logic [15:0]          udp_src_port;
    logic [PORT_ID_W-1:0] own_port;
    logic [7:0]           domain;
  } answer_cfg_t;

  // Peer delay destinations: 01-80-C2-00-00-0E, or 224.0.0.107 and FF02::6B over their multicast MACs
  function automatic frame_cfg_t peer_copy(input frame_cfg_t cfg);
    frame_cfg_t copy;
    copy = cfg;
    if (cfg.transport == 2'd1) begin
      copy.dst_mac = 48'h0100_5E00_006B;
    end else if (cfg.transport == 2'd2) begin
      copy.dst_mac = 48'h3333_0000_006B;
    end else begin
      copy.dst_mac = 48'h0180_C200_000E;
    end
    copy.dst_ip4   = 32'hE000_006B;
    copy.dst_ip6   = {16'hFF02, 96'h0, 16'h006B};
    copy.hop_limit = 8'd1;
    return copy;
  endfunction

  function automatic answer_cfg_t answer_of(input frame_cfg_t cfg);
    answer_cfg_t answer;
    answer.transport = cfg.transport;
    answer.vlan_en = cfg.vlan_en;
    answer.vlan_pcp = cfg.vlan_pcp;
    answer.vlan_vid = cfg.vlan_vid;
    answer.src_mac = cfg.src_mac;
    answer.src_ip4 = cfg.src_ip4;
    answer.src_ip6 = cfg.src_ip6;
    answer.dscp = cfg.dscp;
    answer.udp_src_port = cfg.udp_src_port;
    answer.own_port = cfg.own_port;
    answer.domain = cfg.domain;
    return answer;
  endfunction

  // Frame length in beats: 44-byte messages give 60 (L2, padded), 86 (IPv4) or 106 (IPv6) bytes, 54-byte
  // messages 68, 96 or 116, and a tag adds 4
  function automatic logic [3:0] beats_of(input logic peer, input frame_cfg_t cfg);
    int bytes;
    if (cfg.transport == 2'd1) begin
      bytes = 86;
    end else if (cfg.transport == 2'd2) begin
      bytes = 106;
    end else begin
      bytes = 58;
    end
    bytes = bytes + (peer ? 10 : 0) + (cfg.vlan_en ? 4 : 0);
    if (bytes < 60) begin
      bytes = 60;
    end
    return 4'((bytes + 15) / 16);
  endfunction

  logic fup_open;
  logic take;
  tx_kind_e take_kind;
  logic [PTP_SEQ_W-1:0] take_seq;
  logic done_any;
  logic beat;
  logic stall;
  logic [1:0] phase_r;
  logic sent_r;
  tx_kind_e kind_want_r;
  logic [PTP_SEQ_W-1:0] seq_want_r;
  logic [PTP_SEQ_W-1:0] dreq_count_r;
  logic [PTP_SEQ_W-1:0] preq_count_r;
  logic resp_ok_r;

  // Frame registers of the request cycle, the copy each kind should use, and register changes while the
  // frame is built
  frame_cfg_t cfg_now;
  frame_cfg_t cfg_r;
  frame_cfg_t copy_want;
  frame_cfg_t taken_cfg_r;
  answer_cfg_t resp_cfg_r;
  logic changed;
  logic [3:0] changes_r;
  logic [31:0] timeout_copy_r;

  // Request, frame and report ages
  logic [3:0] build_age_r;
  logic [3:0] beats_r;
  logic [WIDE_W-1:0] limit_r;
  logic [WIDE_W-1:0] wait_age_r;
  logic [3:0] sof_age_r;
  logic [WIDE_W-1:0] waited;
  logic [WIDE_W-1:0] remain_want;
  logic [4:0] frame_beats;

  // Cycles since the request without a stall, from 1 in the cycle after it
  logic [WIDE_W-1:0] total_r;

  assign beat = o_tx_tvalid && i_tx_tready;
  assign stall = o_tx_tvalid && !i_tx_tready;
  assign done_any = o_dreq_done_valid || o_pd_done_valid;

  // The request that should be taken: Follow_Up once its Pdelay_Resp has reported ok, then Delay_Req, then
  // Pdelay_Req, then Pdelay_Resp, and none while a frame is held
  assign fup_open = i_fup_valid && resp_ok_r;
  assign take = phase_r == P_IDLE && (fup_open || i_dreq_req || i_preq_valid || i_resp_valid);

  always_comb begin
    if (fup_open) begin
      take_kind = TX_PDELAY_FUP;
      take_seq  = i_fup.seq_id;
    end else if (i_dreq_req) begin
      take_kind = TX_DELAY_REQ;
      take_seq  = dreq_count_r;
    end else if (i_preq_valid) begin
      take_kind = TX_PDELAY_REQ;
      take_seq  = preq_count_r;
    end else begin
      take_kind = TX_PDELAY_RESP;
      take_seq  = i_resp.seq_id;
    end
  end

  always_comb begin
    cfg_now.transport = i_cfg.transport;
    cfg_now.vlan_en = i_cfg.vlan_en;
    cfg_now.vlan_pcp = i_cfg.vlan_pcp;
    cfg_now.vlan_vid = i_cfg.vlan_vid;
    cfg_now.dst_mac = i_cfg.dst_mac;
    cfg_now.src_mac = i_cfg.src_mac;
    cfg_now.src_ip4 = i_cfg.src_ip4;
    cfg_now.dst_ip4 = i_cfg.dst_ip4;
    cfg_now.src_ip6 = i_cfg.src_ip6;
    cfg_now.dst_ip6 = i_cfg.dst_ip6;
    cfg_now.dscp = i_cfg.dscp;
    cfg_now.hop_limit = i_cfg.hop_limit;
    cfg_now.udp_src_port = i_cfg.udp_src_port;
    cfg_now.own_port = i_cfg.own_port;
    cfg_now.domain = i_cfg.domain;
  end

  // A Follow_Up is built from the Pdelay_Resp's registers, with the peer delay destinations
  always_comb begin
    copy_want = cfg_now;
    if (take_kind == TX_PDELAY_FUP) begin
      copy_want.transport = resp_cfg_r.transport;
      copy_want.vlan_en = resp_cfg_r.vlan_en;
      copy_want.vlan_pcp = resp_cfg_r.vlan_pcp;
      copy_want.vlan_vid = resp_cfg_r.vlan_vid;
      copy_want.src_mac = resp_cfg_r.src_mac;
      copy_want.src_ip4 = resp_cfg_r.src_ip4;
      copy_want.src_ip6 = resp_cfg_r.src_ip6;
      copy_want.dscp = resp_cfg_r.dscp;
      copy_want.udp_src_port = resp_cfg_r.udp_src_port;
      copy_want.own_port = resp_cfg_r.own_port;
      copy_want.domain = resp_cfg_r.domain;
    end
    if (take_kind != TX_DELAY_REQ) begin
      copy_want = peer_copy(copy_want);
    end
  end

  // The registers may change in every cycle
  assign changed = cfg_now != cfg_r;

  always_ff @(posedge i_clk) begin
    cfg_r <= cfg_now;
    timeout_copy_r <= i_cfg.timeout;
    if (take) begin
      taken_cfg_r <= copy_want;
      kind_want_r <= take_kind;
      seq_want_r  <= take_seq;
    end
    if (take && take_kind == TX_PDELAY_RESP) begin
      resp_cfg_r <= answer_of(cfg_now);
    end
  end

  // Sequence counters and the Follow_Up permission, as the order rule gives them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dreq_count_r <= '0;
      preq_count_r <= '0;
      resp_ok_r <= 1'b0;
    end else begin
      if (take && take_kind == TX_DELAY_REQ) begin
        dreq_count_r <= dreq_count_r + 1'b1;
      end
      if (take && take_kind == TX_PDELAY_REQ) begin
        preq_count_r <= preq_count_r + 1'b1;
      end
      if (take && (take_kind == TX_PDELAY_FUP || take_kind == TX_PDELAY_RESP)) begin
        resp_ok_r <= 1'b0;
      end else if (o_pd_done_valid && o_pd_done.kind == TX_PDELAY_RESP && o_pd_done.ok) begin
        resp_ok_r <= 1'b1;
      end
    end
  end

  // Phase of the request in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= P_IDLE;
      sent_r <= 1'b0;
      build_age_r <= '0;
      beats_r <= '0;
      limit_r <= '0;
      wait_age_r <= '0;
      total_r <= '0;
      changes_r <= '0;
    end else begin
      sent_r <= take;
      case (phase_r)
        P_IDLE: begin
          if (take) begin
            phase_r <= P_BUILD;
            build_age_r <= 4'd1;
            beats_r <= '0;
            total_r <= WIDE_W'(1);
            changes_r <= '0;
          end
        end
        P_BUILD, P_SEND: begin
          if (phase_r == P_BUILD && build_age_r != '1) begin
            build_age_r <= build_age_r + 4'd1;
          end
          if (phase_r == P_BUILD && changed && changes_r != '1) begin
            changes_r <= changes_r + 4'd1;
          end
          if (!stall) begin
            total_r <= total_r + WIDE_W'(1);
          end
          if (beat) begin
            beats_r <= beats_r + 4'd1;
            phase_r <= P_SEND;
          end
          if (beat && o_tx_tlast) begin
            phase_r <= P_WAIT;
            limit_r <= WIDE_W'(timeout_copy_r) + WIDE_W'(REPORT_CYCLES);
            wait_age_r <= WIDE_W'(1);
          end
        end
        default: begin
          if (done_any) begin
            phase_r <= P_IDLE;
          end else begin
            wait_age_r <= wait_age_r + WIDE_W'(1);
            total_r <= total_r + WIDE_W'(1);
          end
        end
      endcase
    end
  end

  // Cycles since the sideband was taken, held at 15
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sof_age_r <= '0;
    end else if (sof_take) begin
      sof_age_r <= 4'd1;
    end else if (sof_age_r != '0 && sof_age_r != '1) begin
      sof_age_r <= sof_age_r + 4'd1;
    end
  end

  assign frame_beats = 5'(beats_r) + 5'(beats_left_r);

  // Timeout count the unit should hold in the cycles after the last beat
  assign waited = wait_age_r - WIDE_W'(1);
  assign remain_want = (waited >= limit_r - WIDE_W'(REPORT_CYCLES)) ? '0 :
      limit_r - WIDE_W'(REPORT_CYCLES) - waited;

  // Reports of each kind, first beats at the bound, stalls, reports of frames built under register writes,
  // Follow_Ups taken, and requests taken while others waited, for the testbench
  int unsigned reports_ok;
  int unsigned reports_abandoned;
  int unsigned bounds_met;
  int unsigned stalls_seen;
  int unsigned written_reports;
  int unsigned kind_reports[4];
  int unsigned fups_taken;
  int unsigned contested_takes;

  initial begin
    reports_ok = 0;
    reports_abandoned = 0;
    bounds_met = 0;
    stalls_seen = 0;
    written_reports = 0;
    kind_reports = '{default: 0};
    fups_taken = 0;
    contested_takes = 0;
  end
  always @(posedge i_clk) begin
    if (i_rst_n && done_any && phase_r == P_WAIT) begin
      if (o_dreq_done_valid ? o_dreq_done.ok : o_pd_done.ok) begin
        reports_ok <= reports_ok + 1;
      end else begin
        reports_abandoned <= reports_abandoned + 1;
      end
      kind_reports[kind_want_r] <= kind_reports[kind_want_r] + 1;
    end
    if (i_rst_n && phase_r == P_BUILD && o_tx_tvalid && build_age_r == 4'(BUILD_CYCLES)) begin
      bounds_met <= bounds_met + 1;
    end
    if (i_rst_n && done_any && phase_r == P_WAIT && changes_r != '0) begin
      written_reports <= written_reports + 1;
    end
    if (i_rst_n && phase_r == P_SEND && stall) begin
      stalls_seen <= stalls_seen + 1;
    end
    if (i_rst_n && o_fup_ready) begin
      fups_taken <= fups_taken + 1;
    end
    if (i_rst_n && take && (int'(fup_open) + int'(i_dreq_req) + int'(i_preq_valid) + int'(i_resp_valid)) > 1) begin
      contested_takes <= contested_takes + 1;
    end
  end

  // At most one frame held: a request is taken only with none, busy until its report
  a_busy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_dreq_busy == (phase_r != P_IDLE));

  // Request order, and a Follow_Up only after an ok Pdelay_Resp report with no answer taken since
  a_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_fup_ready == (take && take_kind == TX_PDELAY_FUP) &&
      o_preq_ready == (take && take_kind == TX_PDELAY_REQ) &&
      o_resp_ready == (take && take_kind == TX_PDELAY_RESP));
  a_fup_after_resp :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_fup_ready |-> resp_ok_r);

  // One announcement per taken request, of its kind and sequenceId
  a_sent :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (o_dreq_sent_valid || o_pd_sent_valid) == sent_r && !(o_dreq_sent_valid && o_pd_sent_valid));
  a_sent_dreq :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_dreq_sent_valid |-> kind_want_r == TX_DELAY_REQ && o_dreq_sent_seq == seq_want_r);
  a_sent_pd :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_pd_sent_valid |->
      kind_want_r != TX_DELAY_REQ && o_pd_sent_kind == kind_want_r && o_pd_sent_seq == seq_want_r);

  // Beats only for a request whose frame is not complete, 4 to 8 of them with tlast on the last
  a_beat_phase :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_tx_tvalid |-> phase_r inside {P_BUILD, P_SEND});
  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) phase_r == P_SEND |-> o_tx_tvalid);
  a_beats_min :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      beat && o_tx_tlast |-> beats_r >= 4'(MIN_BEATS - 1));
  a_beats_max :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      beat && !o_tx_tlast |-> beats_r < 4'(MAX_BEATS - 1));

  // One report per taken request, after the last beat, of its kind and sequenceId
  a_done_phase :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      done_any |-> phase_r == P_WAIT && !(o_dreq_done_valid && o_pd_done_valid));
  a_done_dreq :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_dreq_done_valid |-> kind_want_r == TX_DELAY_REQ && o_dreq_done.seq_id == seq_want_r);
  a_done_pd :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_pd_done_valid |->
      kind_want_r != TX_DELAY_REQ && o_pd_done.kind == kind_want_r && o_pd_done.seq_id == seq_want_r);
  a_abandon :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_sts.evt_abandon |-> o_dreq_done_valid && !o_dreq_done.ok);

  // Bound: the first beat in exactly r + 9, the report by L + T + 8
  a_first_beat_exact :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      phase_r == P_BUILD |-> o_tx_tvalid == (build_age_r >= 4'(BUILD_CYCLES)));
  a_report_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) phase_r == P_WAIT |-> wait_age_r <= limit_r);

  // The report within T + 24 cycles that are not stalls, whatever the registers did
  a_total_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      phase_r == P_WAIT |-> total_r <= limit_r + WIDE_W'(FRAME_CYCLES));
  a_build_total :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r == ST_BUILD |-> total_r == WIDE_W'(build_age_r) && build_age_r < 4'(BUILD_CYCLES));
  a_first_total :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      phase_r == P_BUILD && o_tx_tvalid |-> total_r == WIDE_W'(BUILD_CYCLES));
  a_send_total_cycles :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      phase_r == P_SEND |-> total_r == WIDE_W'(BUILD_CYCLES) + WIDE_W'(beats_r));
  a_wait_total :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r == ST_WAIT |->
      total_r + WIDE_W'(1) == WIDE_W'(BUILD_CYCLES) + WIDE_W'(beats_r) + wait_age_r &&
      beats_r <= 4'(MAX_BEATS) && beats_r != '0);

  // The frame is built from the frame registers of the request cycle, or of the Pdelay_Resp's cycle for a
  // Follow_Up, with the peer delay destinations for every peer delay kind
  a_frame_copy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) phase_r != P_IDLE |-> frame_copy_r == taken_cfg_r);
  a_frame_kind :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      phase_r != P_IDLE |-> kind_r == kind_want_r && frame_kind_r == kind_want_r && seq_r == seq_want_r);
  a_answer_copy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      resp_ok_r || (phase_r != P_IDLE && kind_want_r == TX_PDELAY_RESP) |-> answer_copy_r == resp_cfg_r);
  a_armed_copy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) fup_armed_r == resp_ok_r);
  a_counts :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_sts.next_seq == dreq_count_r && o_sts.next_pd_seq == preq_count_r);

  // Unit state against the phase
  a_state_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (state_r == ST_IDLE) == (phase_r == P_IDLE || done_any));
  a_state_build :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (state_r == ST_BUILD) == (phase_r == P_BUILD && !o_tx_tvalid));
  a_state_wait :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (state_r == ST_WAIT) == (phase_r == P_WAIT && !done_any));
  a_start :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) start_r == sent_r);
  a_build_start :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      phase_r == P_BUILD |-> sent_r == (build_age_r == 4'd1));
  a_build_beats :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) phase_r == P_BUILD |-> beats_r == '0);

  // Timeout copy and the sum wait
  a_cfg_copy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) timeout_r == timeout_copy_r);
  a_build_wait :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      phase_r == P_BUILD && build_age_r >= 4'd2 |->
      wait_r == ((build_age_r >= 4'(SUM_WAIT + 2)) ? 3'd0 : 3'(4'(SUM_WAIT + 2) - build_age_r)));

  // Beats of the frame in flight, as many as its kind, transport and tag give
  a_send_left :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) state_r == ST_SEND |-> beats_left_r != '0);
  a_send_total :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r == ST_SEND |-> frame_beats == 5'(beats_of(
      kind_want_r != TX_DELAY_REQ, taken_cfg_r
  )));
  a_send_first :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r == ST_SEND |-> first_beat_r == (beats_r == '0));

  // Timeout count after the last beat
  a_wait_remain :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r == ST_WAIT |-> WIDE_W'(remain_r) == remain_want);
  a_wait_limit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r == ST_WAIT |-> limit_r >= WIDE_W'(REPORT_CYCLES));

  // Sideband window and the t3 pipeline
  a_armed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (state_r == ST_SEND && !first_beat_r) || state_r == ST_WAIT |-> armed_r == !sof_seen_r);
  a_unarmed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !((state_r == ST_SEND && !first_beat_r) || state_r == ST_WAIT) |-> !armed_r && !sof_seen_r);
  a_t3_seen :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) t3_valid_r |-> sof_seen_r);
  a_sof_age :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      sof_seen_r && !t3_valid_r |-> sof_age_r >= 4'd1 && sof_age_r < 4'(T3_CYCLES));
  a_pipe :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      sof_seen_r && !t3_valid_r |-> cap_valid_r == (sof_age_r == 4'd1) && part_valid_r == (sof_age_r == 4'd2) &&
      sum_valid_r == (sof_age_r == 4'd3) && ival_valid_r == (sof_age_r == 4'd4) &&
      add_stage_r == (sof_age_r == 4'd5) && add_valid == (sof_age_r == 4'd6));
  a_sof_in_time :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      sof_seen_r && !t3_valid_r && state_r == ST_WAIT |->
      wait_age_r <= limit_r - WIDE_W'(REPORT_CYCLES) + WIDE_W'(sof_age_r));
  a_idle_pipe :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !(sof_seen_r && !t3_valid_r) |->
      !cap_valid_r && !part_valid_r && !sum_valid_r && !ival_valid_r && !add_stage_r && !add_valid);

endmodule

bind lh_ts_tx lh_ts_tx_sva u_sva (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (i_cfg),
    .i_dreq_req       (i_dreq_req),
    .o_dreq_busy      (o_dreq_busy),
    .o_dreq_sent_valid(o_dreq_sent_valid),
    .o_dreq_sent_seq  (o_dreq_sent_seq),
    .o_dreq_done_valid(o_dreq_done_valid),
    .o_dreq_done      (o_dreq_done),
    .i_preq_valid     (i_preq_valid),
    .o_preq_ready     (o_preq_ready),
    .i_resp_valid     (i_resp_valid),
    .i_resp           (i_resp),
    .o_resp_ready     (o_resp_ready),
    .i_fup_valid      (i_fup_valid),
    .i_fup            (i_fup),
    .o_fup_ready      (o_fup_ready),
    .o_pd_sent_valid  (o_pd_sent_valid),
    .o_pd_sent_kind   (o_pd_sent_kind),
    .o_pd_sent_seq    (o_pd_sent_seq),
    .o_pd_done_valid  (o_pd_done_valid),
    .o_pd_done        (o_pd_done),
    .o_tx_tvalid      (o_tx_tvalid),
    .i_tx_tready      (i_tx_tready),
    .o_tx_tlast       (o_tx_tlast),
    .i_tx_sof_valid   (i_tx_sof_valid),
    .o_sts            (o_sts),
    .state_r          (state_r),
    .start_r          (start_r),
    .beats_left_r     (beats_left_r),
    .first_beat_r     (first_beat_r),
    .remain_r         (remain_r),
    .timeout_r        (timeout_r),
    .armed_r          (armed_r),
    .sof_take         (sof_take),
    .sof_seen_r       (sof_seen_r),
    .cap_valid_r      (cap_valid_r),
    .part_valid_r     (part_valid_r),
    .sum_valid_r      (sum_valid_r),
    .ival_valid_r     (ival_valid_r),
    .add_stage_r      (u_t3_add.valid_1_r),
    .add_valid        (add_valid),
    .t3_valid_r       (t3_valid_r),
    .kind_r           (kind_r),
    .seq_r            (seq_r),
    .fup_armed_r      (fup_armed_r),
    .wait_r           (u_frame.wait_r),
    .frame_copy_r     (u_frame.cfg_r),
    .answer_copy_r    (u_frame.answer_r),
    .frame_kind_r     (u_frame.kind_r)
);
