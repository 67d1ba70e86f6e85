// Concurrent assertions of the lh_ptp_parse proof, for simulation
module lh_ptp_parse_sva (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_rx_tvalid,
    input logic                     i_rx_tlast,
    input logic                     i_rx_tuser,
    input logic                     o_msg_valid,
    input lh_pkg::ptp_msg_t         o_msg,
    input lh_parse_pkg::parse_sts_t o_sts,
    input logic                     rx_valid_r,
    input logic                     rx_last_r,
    input logic                     held_valid_r,
    input logic                     held_last_r,
    input logic                     judge_valid_r,
    input logic                     outcome_valid_r,
    input lh_parse_pkg::outcome_e   outcome_r
);

  import lh_pkg::*;
  import lh_parse_pkg::*;

  localparam int OUT_AT = 4;
  localparam int COUNT_AT = 5;

  logic [COUNT_AT:1] last_r;
  logic [COUNT_AT:1] user_r;
  logic live_r;
  logic [N_OUTCOMES-1:0][CNT_W-1:0] counts;
  logic [N_OUTCOMES-1:0][CNT_W-1:0] counts_r;
  logic [CNT_W-1:0] frames_r;
  logic [N_OUTCOMES-1:0] moved;
  logic [N_OUTCOMES-1:0] unmoved;
  int unsigned moves;
  logic msg_r;
  logic [3:0] msg_type_r;
  logic drop_r;
  logic described;
  logic dropped;
  int unsigned messages_seen;
  int unsigned drops_seen;
  int unsigned frames_seen;

  // Frame ends, dropped by reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else begin
      last_r <= {last_r[COUNT_AT-1:1], i_rx_tvalid && i_rx_tlast};
    end
    user_r <= {user_r[COUNT_AT-1:1], i_rx_tuser};
    live_r <= i_rst_n;
  end

  // Counter changes
  always_comb begin
    counts[OUT_SYNC] = o_sts.cnt_sync;
    counts[OUT_FOLLOW_UP] = o_sts.cnt_follow_up;
    counts[OUT_DELAY_RESP] = o_sts.cnt_delay_resp;
    counts[OUT_MAC_ERR] = o_sts.cnt_mac_err;
    counts[OUT_TRUNCATED] = o_sts.cnt_truncated;
    counts[OUT_VERSION] = o_sts.cnt_version;
    counts[OUT_BAD_NS] = o_sts.cnt_bad_ns;
    counts[OUT_FRAGMENT] = o_sts.cnt_fragment;
    counts[OUT_IPV6_EXT] = o_sts.cnt_ipv6_ext;
    counts[OUT_NON_PTP] = o_sts.cnt_non_ptp;
    counts[OUT_ANNOUNCE] = o_sts.cnt_announce;
    counts[OUT_SIGNALING] = o_sts.cnt_signaling;
    counts[OUT_MANAGEMENT] = o_sts.cnt_management;
    counts[OUT_PDELAY] = o_sts.cnt_pdelay;
    counts[OUT_OTHER_TYPE] = o_sts.cnt_other_type;
    moves = 0;
    for (int index = 0; index < N_OUTCOMES; index++) begin
      moved[index] = counts[index] == counts_r[index] + CNT_W'(1);
      unmoved[index] = counts[index] == counts_r[index];
      moves = moves + int'(moved[index]);
    end
  end

  assign described = moved[OUT_SYNC] || moved[OUT_FOLLOW_UP] || moved[OUT_DELAY_RESP] || moved[OUT_PDELAY];
  assign dropped = moved[OUT_MAC_ERR] || moved[OUT_TRUNCATED] || moved[OUT_VERSION] || moved[OUT_BAD_NS] ||
      moved[OUT_FRAGMENT] || moved[OUT_IPV6_EXT];

  always_ff @(posedge i_clk) begin
    counts_r <= counts;
    frames_r <= o_sts.cnt_frames;
    msg_r <= o_msg_valid;
    msg_type_r <= o_msg.msg_type;
    drop_r <= o_sts.evt_drop;
  end

  // Descriptors, drops and counted frames, for the testbench
  initial begin
    messages_seen = 0;
    drops_seen = 0;
    frames_seen = 0;
  end
  always @(posedge i_clk) begin
    if (i_rst_n && o_msg_valid && last_r[OUT_AT]) begin
      messages_seen <= messages_seen + 1;
    end
    if (i_rst_n && o_sts.evt_drop && last_r[OUT_AT]) begin
      drops_seen <= drops_seen + 1;
    end
    if (i_rst_n && live_r && last_r[COUNT_AT] && moves == 1) begin
      frames_seen <= frames_seen + 1;
    end
  end

  // A descriptor or drop pulse comes exactly four cycles after a last beat, never both
  a_msg_when :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_msg_valid |-> last_r[OUT_AT]);
  a_drop_when :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_sts.evt_drop |-> last_r[OUT_AT]);
  a_msg_not_drop :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(o_msg_valid && o_sts.evt_drop));

  // Pipeline stages hold exactly the frame ends on their way
  a_rx_stage :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (rx_valid_r && rx_last_r) == last_r[1]);
  a_held_stage :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (held_valid_r && held_last_r) == last_r[2]);
  a_judge_stage :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) judge_valid_r == last_r[3]);
  a_outcome_stage :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) outcome_valid_r == last_r[OUT_AT]);
  a_outcome_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(outcome_r) < N_OUTCOMES);

  // A frame counts once, in exactly one outcome counter and in CNT_FRAMES, five cycles after its last beat
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) live_r |-> (moved | unmoved) == '1);
  a_count_one :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) live_r |-> moves == int'(last_r[COUNT_AT]));
  a_frames_step :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      live_r |-> o_sts.cnt_frames == frames_r + CNT_W'(last_r[COUNT_AT]));

  // The descriptor's frame counts as its message type, and a dropped frame as a drop
  a_count_msg :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) live_r |-> msg_r == described);
  a_count_drop :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) live_r |-> drop_r == dropped);
  // A frame with the MAC error flag on its last beat counts as a MAC error, and no other frame does
  a_count_mac_err :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      live_r |-> moved[OUT_MAC_ERR] == (last_r[COUNT_AT] && user_r[COUNT_AT]));
  a_count_type :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      live_r && msg_r |-> moved[OUT_SYNC] == (msg_type_r == PTP_SYNC) &&
      moved[OUT_FOLLOW_UP] == (msg_type_r == PTP_FOLLOW_UP) &&
      moved[OUT_DELAY_RESP] == (msg_type_r == PTP_DELAY_RESP) &&
      moved[OUT_PDELAY] == (msg_type_r == PTP_PDELAY_REQ || msg_type_r == PTP_PDELAY_RESP ||
          msg_type_r == PTP_PDELAY_RESP_FU));

  // Reset clears the counters
  a_reset_counts :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !live_r |-> o_sts.cnt_frames == '0 && counts == '0);

endmodule

bind lh_ptp_parse lh_ptp_parse_sva u_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_rx_tvalid    (i_rx_tvalid),
    .i_rx_tlast     (i_rx_tlast),
    .i_rx_tuser     (i_rx_tuser),
    .o_msg_valid    (o_msg_valid),
    .o_msg          (o_msg),
    .o_sts          (o_sts),
    .rx_valid_r     (rx_valid_r),
    .rx_last_r      (rx_last_r),
    .held_valid_r   (held_valid_r),
    .held_last_r    (held_last_r),
    .judge_valid_r  (judge_valid_r),
    .outcome_valid_r(outcome_valid_r),
    .outcome_r      (outcome_r)
);
