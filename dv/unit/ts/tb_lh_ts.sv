// Stamp path harness: four feed receive units, the timing receive unit, four stampers and the lane router
`timescale 1ns / 1ps

module tb_lh_ts;

  import lh_pkg::*;

  localparam int INFO_W = $bits(sof_info_t);
  localparam int STAMP_W = $bits(stamp_t);
  localparam int SMSG_W = $bits(smsg_t);
  localparam int RX_STS_W = $bits(tsrx_sts_t);
  localparam int STAMP_STS_W = $bits(stamp_sts_t);

  // Clock and reset
  logic clk;
  logic rst_n;

  // Reset is held from time zero until the test takes it over
  initial clk = 1'b0;
  initial rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // Time bus and configuration, driven by the test
  logic [47:0] tod_sec;
  logic [31:0] tod_ns;
  logic [15:0] tod_subns;
  logic [3:0] tod_epoch;
  logic [31:0] byte_time;
  logic [N_PORTS-1:0][31:0] rx_latency;
  logic [N_FEED_PORTS-1:0] line_sel;

  // Receive streams, port 4 is the timing port
  logic [N_PORTS-1:0] rx_tvalid;
  logic [N_PORTS-1:0] rx_tlast;
  logic [N_PORTS-1:0] rx_tuser;
  logic [N_PORTS-1:0] sof_valid;
  logic [N_PORTS-1:0][LANE_W-1:0] sof_lane;
  logic [N_PORTS-1:0] tag_valid;
  logic [N_PORTS-1:0][TAG_W-1:0] tag;
  logic [N_PORTS-1:0] info_valid;
  logic [N_PORTS-1:0][INFO_W-1:0] info;
  logic [N_PORTS-1:0][RX_STS_W-1:0] rx_sts;

  // Event lanes and stamps
  logic [N_FEED_PORTS-1:0] evt_valid;
  logic [N_FEED_PORTS-1:0] evt_ready;
  logic [N_FEED_PORTS-1:0][TAG_W-1:0] evt_tag;
  logic [N_FEED_PORTS-1:0][OFFSET_W-1:0] evt_end_off;
  logic [N_FEED_PORTS-1:0] evt_feed;
  logic [N_FEED_PORTS-1:0][SEQ_W-1:0] evt_seq;
  logic [N_FEED_PORTS-1:0] evt_winner;
  logic [N_FEED_PORTS-1:0] stamp_valid;
  logic [N_FEED_PORTS-1:0][STAMP_W-1:0] stamp;
  logic [N_FEED_PORTS-1:0][STAMP_STS_W-1:0] stamp_sts;

  // Matcher side of the router
  logic [N_FEEDS-1:0] out_valid;
  logic [N_FEEDS-1:0] out_ready;
  logic [N_FEEDS-1:0][SMSG_W-1:0] out_msg;

  tod_bus_t tod;
  logic [N_FEED_PORTS-1:0] sof_rd_en;
  logic [N_FEED_PORTS-1:0][SOF_IDX_W-1:0] sof_rd_idx;
  sof_entry_t [N_FEED_PORTS-1:0] sof_rd_data;
  logic [N_FEED_PORTS-1:0] sof_rd_valid;
  logic [N_FEED_PORTS-1:0] lane_valid;
  logic [N_FEED_PORTS-1:0] lane_ready;
  smsg_t [N_FEED_PORTS-1:0] lane_msg;
  smsg_t [N_FEEDS-1:0] route_msg;

  assign tod.now.sec = tod_sec;
  assign tod.now.ns = tod_ns;
  assign tod.now.subns = tod_subns;
  assign tod.epoch = tod_epoch;
  assign tod.sec_edge = 1'b0;
  assign tod.stepped = 1'b0;

  for (genvar port = 0; port < N_PORTS; port++) begin : g_rx
    tsrx_cfg_t                  rx_cfg;
    sof_info_t                  rx_info;
    tsrx_sts_t                  rx_status;
    logic                       rd_en;
    logic       [SOF_IDX_W-1:0] rd_idx;
    sof_entry_t                 rd_data;
    logic                       rd_valid;

    assign rx_cfg.rx_latency = rx_latency[port];
    assign info[port] = rx_info;
    assign rx_sts[port] = rx_status;

    if (port < N_FEED_PORTS) begin : g_feed_port
      assign rd_en = sof_rd_en[port];
      assign rd_idx = sof_rd_idx[port];
      assign sof_rd_data[port] = rd_data;
      assign sof_rd_valid[port] = rd_valid;
    end else begin : g_timing_port
      assign rd_en  = 1'b0;
      assign rd_idx = '0;
    end

    lh_ts_rx #(
        .FEED((port < N_FEED_PORTS) ? 1 : 0)
    ) u_ts_rx (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_tod           (tod),
        .i_byte_time     (byte_time),
        .i_cfg           (rx_cfg),
        .i_rx_tvalid     (rx_tvalid[port]),
        .i_rx_tdata      ('0),
        .i_rx_tkeep      ('1),
        .i_rx_tlast      (rx_tlast[port]),
        .i_rx_tuser      (rx_tuser[port]),
        .i_sof_valid     (sof_valid[port]),
        .i_sof_lane      (sof_lane[port]),
        .o_tag_valid     (tag_valid[port]),
        .o_tag           (tag[port]),
        .i_sof_rd_en     (rd_en),
        .i_sof_rd_idx    (rd_idx),
        .o_sof_rd_data   (rd_data),
        .o_sof_rd_valid  (rd_valid),
        .o_sof_info_valid(info_valid[port]),
        .o_sof_info      (rx_info),
        .o_sts           (rx_status)
    );
  end

  for (genvar lane = 0; lane < N_FEED_PORTS; lane++) begin : g_lane
    stamp_cfg_t lane_cfg;
    evt_t       lane_evt;
    stamp_t     lane_stamp;
    stamp_sts_t lane_status;

    assign lane_cfg.line = line_e'(line_sel[lane]);
    assign lane_evt.tag = evt_tag[lane];
    assign lane_evt.end_off = evt_end_off[lane];
    assign lane_evt.feed = evt_feed[lane];
    assign lane_evt.seq = evt_seq[lane];
    assign lane_evt.winner = evt_winner[lane];
    assign stamp[lane] = lane_stamp;
    assign stamp_sts[lane] = lane_status;

    lh_msg_stamp u_msg_stamp (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_tod         (tod),
        .i_byte_time   (byte_time),
        .i_cfg         (lane_cfg),
        .i_evt_valid   (evt_valid[lane]),
        .o_evt_ready   (evt_ready[lane]),
        .i_evt         (lane_evt),
        .o_sof_rd_en   (sof_rd_en[lane]),
        .o_sof_rd_idx  (sof_rd_idx[lane]),
        .i_sof_rd_data (sof_rd_data[lane]),
        .i_sof_rd_valid(sof_rd_valid[lane]),
        .o_stamp_valid (stamp_valid[lane]),
        .o_stamp       (lane_stamp),
        .o_msg_valid   (lane_valid[lane]),
        .i_msg_ready   (lane_ready[lane]),
        .o_msg         (lane_msg[lane]),
        .o_sts         (lane_status)
    );
  end

  lh_lane_route u_lane_route (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_msg_valid(lane_valid),
      .o_msg_ready(lane_ready),
      .i_msg      (lane_msg),
      .o_msg_valid(out_valid),
      .i_msg_ready(out_ready),
      .o_msg      (route_msg)
  );

  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_out
    assign out_msg[feed] = route_msg[feed];
  end

endmodule
