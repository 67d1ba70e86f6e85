// Proof checker of lh_ts_tx: one frame and one report per request within the bound, at any register write rate
module lh_ts_tx_fv #(
    parameter int FRAME_CFG_W = 552
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input lh_tstx_pkg::tstx_cfg_t     i_cfg,
    input logic                       i_dreq_req,
    input logic                       o_dreq_busy,
    input logic                       o_dreq_sent_valid,
    input logic [lh_pkg::PTP_SEQ_W-1:0] o_dreq_sent_seq,
    input logic                       o_dreq_done_valid,
    input lh_pkg::dreq_done_t         o_dreq_done,
    input logic                       o_tx_tvalid,
    input logic                       i_tx_tready,
    input logic                       o_tx_tlast,
    input logic                       i_tx_sof_valid,
    input lh_tstx_pkg::tstx_sts_t     o_sts,
    input logic [1:0]                 state_r,
    input logic                       start_r,
    input logic [2:0]                 beats_left_r,
    input logic                       first_beat_r,
    input logic [31:0]                remain_r,
    input logic [31:0]                timeout_r,
    input logic                       armed_r,
    input logic                       sof_take,
    input logic                       sof_seen_r,
    input logic                       cap_valid_r,
    input logic                       part_valid_r,
    input logic                       sum_valid_r,
    input logic                       ival_valid_r,
    input logic                       add_stage_r,
    input logic                       add_valid,
    input logic                       t3_valid_r,
    input logic [2:0]                 wait_r,
    input logic [FRAME_CFG_W-1:0]     frame_copy_r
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
  localparam int MAX_BEATS = 7;
  localparam int REPORT_CYCLES = 8;
  localparam int FRAME_CYCLES = 15;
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

  if ($bits(frame_cfg_t) != FRAME_CFG_W) begin : g_bad_copy
    $error("lh_ts_tx_fv expects a frame register copy of %0d bits", FRAME_CFG_W);
  end

  logic started_r = 1'b0;
  logic checking;
  logic take;
  logic beat;
  logic stall;
  logic [1:0] phase_r;
  logic sent_r;
  logic [PTP_SEQ_W-1:0] seq_r;

  // Frame registers of the request cycle, and register changes while the frame is built
  frame_cfg_t cfg_now;
  frame_cfg_t cfg_r;
  frame_cfg_t taken_cfg_r;
  logic changed;
  logic [3:0] changes_r;
  logic [31:0] timeout_copy_r;

  // Request, frame and report ages
  logic [3:0] build_age_r;
  logic [2:0] beats_r;
  logic [WIDE_W-1:0] limit_r;
  logic [WIDE_W-1:0] wait_age_r;
  logic [3:0] sof_age_r;
  logic [WIDE_W-1:0] waited;
  logic [WIDE_W-1:0] remain_want;
  logic [3:0] frame_beats;

  // Cycles since the request without a stall, from 1 in the cycle after it
  logic [WIDE_W-1:0] total_r;

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  assign checking = started_r && i_rst_n;
  assign take = i_dreq_req && !o_dreq_busy;
  assign beat = o_tx_tvalid && i_tx_tready;
  assign stall = o_tx_tvalid && !i_tx_tready;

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

  // The registers may change in every cycle
  assign changed = cfg_now != cfg_r;

  always_ff @(posedge i_clk) begin
    cfg_r <= cfg_now;
    timeout_copy_r <= i_cfg.timeout;
    if (take) begin
      taken_cfg_r <= cfg_now;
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
            beats_r <= beats_r + 3'd1;
            phase_r <= P_SEND;
          end
          if (beat && o_tx_tlast) begin
            phase_r <= P_WAIT;
            limit_r <= WIDE_W'(timeout_copy_r) + WIDE_W'(REPORT_CYCLES);
            wait_age_r <= WIDE_W'(1);
          end
        end
        default: begin
          if (o_dreq_done_valid) begin
            phase_r <= P_IDLE;
          end else begin
            wait_age_r <= wait_age_r + WIDE_W'(1);
            total_r <= total_r + WIDE_W'(1);
          end
        end
      endcase
    end
  end

  // Sequence of the request, and cycles since its sideband was taken, held at 15
  always_ff @(posedge i_clk) begin
    if (o_dreq_sent_valid) begin
      seq_r <= o_dreq_sent_seq;
    end
    if (!i_rst_n) begin
      sof_age_r <= '0;
    end else if (sof_take) begin
      sof_age_r <= 4'd1;
    end else if (sof_age_r != '0 && sof_age_r != '1) begin
      sof_age_r <= sof_age_r + 4'd1;
    end
  end

  assign frame_beats = 4'(beats_r) + 4'(beats_left_r);

  // Timeout count the unit should hold in the cycles after the last beat
  assign waited = wait_age_r - WIDE_W'(1);
  assign remain_want = (waited >= limit_r - WIDE_W'(REPORT_CYCLES)) ? '0 :
      limit_r - WIDE_W'(REPORT_CYCLES) - waited;

  always_comb begin
    if (checking) begin
      // One request at a time, announced in the next cycle, busy until its report
      a_take_idle : assert (!take || phase_r == P_IDLE);
      a_busy : assert (o_dreq_busy == (phase_r != P_IDLE));
      a_sent : assert (o_dreq_sent_valid == sent_r);

      // Beats only for a request whose frame is not complete, and 4 to 7 of them with tlast on the last
      a_beat_phase : assert (!o_tx_tvalid || phase_r == P_BUILD || phase_r == P_SEND);
      a_beat_hold : assert (phase_r != P_SEND || o_tx_tvalid);
      a_beats_min : assert (!(beat && o_tx_tlast) || beats_r >= 3'(MIN_BEATS - 1));
      a_beats_max : assert (!(beat && !o_tx_tlast) || beats_r < 3'(MAX_BEATS - 1));

      // One report, after the last beat, for this request, and an abandon only with it
      a_done_phase : assert (!o_dreq_done_valid || phase_r == P_WAIT);
      a_done_seq : assert (!o_dreq_done_valid || o_dreq_done.seq_id == seq_r);
      a_seq_held : assert (phase_r == P_IDLE || o_dreq_sent_valid || o_dreq_sent_seq == seq_r);
      a_abandon : assert (!o_sts.evt_abandon || (o_dreq_done_valid && !o_dreq_done.ok));

      // Bound: the first beat in exactly r + 9, the report by L + T + 8
      if (phase_r == P_BUILD) begin
        a_first_beat_exact : assert (o_tx_tvalid == (build_age_r >= 4'(BUILD_CYCLES)));
      end
      a_report_bound : assert (phase_r != P_WAIT || wait_age_r <= limit_r);

      // The report within T + 23 cycles that are not stalls, whatever the registers did
      a_total_bound : assert (phase_r != P_WAIT || total_r <= limit_r + WIDE_W'(FRAME_CYCLES));
      if (state_r == ST_BUILD) begin
        a_build_total : assert (total_r == WIDE_W'(build_age_r) && build_age_r < 4'(BUILD_CYCLES));
      end
      if (phase_r == P_BUILD && o_tx_tvalid) begin
        a_first_total : assert (total_r == WIDE_W'(BUILD_CYCLES));
      end
      if (phase_r == P_SEND) begin
        a_send_total_cycles : assert (total_r == WIDE_W'(BUILD_CYCLES) + WIDE_W'(beats_r));
      end
      if (state_r == ST_WAIT) begin
        a_wait_total : assert (total_r + WIDE_W'(1) == WIDE_W'(BUILD_CYCLES) + WIDE_W'(beats_r) + wait_age_r);
        a_wait_beats : assert (beats_r <= 3'(MAX_BEATS) && beats_r != '0);
      end

      // The frame is built from the frame registers of the request cycle
      if (phase_r != P_IDLE) begin
        a_frame_copy : assert (frame_copy_r == taken_cfg_r);
      end

      // Unit state against the phase
      a_state_idle : assert ((state_r == ST_IDLE) == (phase_r == P_IDLE || o_dreq_done_valid));
      a_state_build : assert ((state_r == ST_BUILD) == (phase_r == P_BUILD && !o_tx_tvalid));
      a_state_wait : assert ((state_r == ST_WAIT) == (phase_r == P_WAIT && !o_dreq_done_valid));
      a_start : assert (start_r == sent_r);
      a_build_start : assert (phase_r != P_BUILD || sent_r == (build_age_r == 4'd1));
      a_build_beats : assert (phase_r != P_BUILD || beats_r == '0);

      // Timeout copy and the sum wait
      a_cfg_copy : assert (timeout_r == timeout_copy_r);
      if (phase_r == P_BUILD && build_age_r >= 4'd2) begin
        a_build_wait : assert (wait_r == ((build_age_r >= 4'(SUM_WAIT + 2)) ? 3'd0 :
                                          3'(4'(SUM_WAIT + 2) - build_age_r)));
      end

      // Beats of the frame in flight
      if (state_r == ST_SEND) begin
        a_send_left : assert (beats_left_r != '0);
        a_send_total : assert (frame_beats == 4'd4 || frame_beats == 4'd6 || frame_beats == 4'd7);
        a_send_first : assert (first_beat_r == (beats_r == '0));
      end

      // Timeout count after the last beat
      if (state_r == ST_WAIT) begin
        a_wait_remain : assert (WIDE_W'(remain_r) == remain_want);
        a_wait_limit : assert (limit_r >= WIDE_W'(REPORT_CYCLES));
      end

      // Sideband window and the t3 pipeline
      if ((state_r == ST_SEND && !first_beat_r) || state_r == ST_WAIT) begin
        a_armed : assert (armed_r == !sof_seen_r);
      end else begin
        a_unarmed : assert (!armed_r && !sof_seen_r);
      end
      a_t3_seen : assert (!t3_valid_r || sof_seen_r);
      if (sof_seen_r && !t3_valid_r) begin
        a_sof_age : assert (sof_age_r >= 4'd1 && sof_age_r < 4'(T3_CYCLES));
        a_cap : assert (cap_valid_r == (sof_age_r == 4'd1));
        a_part : assert (part_valid_r == (sof_age_r == 4'd2));
        a_sum : assert (sum_valid_r == (sof_age_r == 4'd3));
        a_ival : assert (ival_valid_r == (sof_age_r == 4'd4));
        a_add_stage : assert (add_stage_r == (sof_age_r == 4'd5));
        a_add_valid : assert (add_valid == (sof_age_r == 4'd6));
        if (state_r == ST_WAIT) begin
          a_sof_in_time : assert (wait_age_r <= limit_r - WIDE_W'(REPORT_CYCLES) + WIDE_W'(sof_age_r));
        end
      end else begin
        a_idle_pipe : assert (!cap_valid_r && !part_valid_r && !sum_valid_r && !ival_valid_r && !add_stage_r &&
                              !add_valid);
      end
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (checking) begin
      c_ok : cover (o_dreq_done_valid && o_dreq_done.ok);
      c_abandon : cover (o_dreq_done_valid && !o_dreq_done.ok);
      c_stall : cover (phase_r == P_SEND && stall);
      c_seven_beats : cover (beat && o_tx_tlast && beats_r == 3'(MAX_BEATS - 1));
      c_first_beat_stalled : cover (phase_r == P_BUILD && o_tx_tvalid && build_age_r > 4'(BUILD_CYCLES));
      c_first_beat_written : cover (phase_r == P_BUILD && o_tx_tvalid && build_age_r == 4'(BUILD_CYCLES) &&
                                    changes_r == 4'(BUILD_CYCLES - 1));
      c_total_bound : cover (o_dreq_done_valid && total_r == limit_r + WIDE_W'(FRAME_CYCLES) &&
                             limit_r > WIDE_W'(REPORT_CYCLES) && changes_r != '0);
      c_report_bound : cover (o_dreq_done_valid && o_dreq_done.ok && wait_age_r == limit_r &&
                              limit_r > WIDE_W'(REPORT_CYCLES));
      c_stray : cover (i_tx_sof_valid && !sof_take && phase_r != P_IDLE);
    end
  end

endmodule

bind lh_ts_tx lh_ts_tx_fv u_fv (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (i_cfg),
    .i_dreq_req       (i_dreq_req),
    .o_dreq_busy      (o_dreq_busy),
    .o_dreq_sent_valid(o_dreq_sent_valid),
    .o_dreq_sent_seq  (o_dreq_sent_seq),
    .o_dreq_done_valid(o_dreq_done_valid),
    .o_dreq_done      (o_dreq_done),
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
    .wait_r           (u_frame.wait_r),
    .frame_copy_r     (u_frame.cfg_r)
);
