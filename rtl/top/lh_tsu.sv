// Loggerhead-TSU top level.
// Every unit takes its time from the one bus that lh_tod publishes. The receive unit of feed port n serves stamp lane
// n, the lane router hands each stamped message to the matcher of its feed, and matcher records and histogram dumps
// go to the record writer. On the timing port the parser hands PTP messages to the engine, which exchanges
// Delay_Req with the transmitter and gives each measurement to the servo that steers lh_tod. The register block
// configures every unit and collects its status.
module lh_tsu (
    // Clock and reset
    input logic i_clk,
    input logic i_rst_n,

    // Feed receive streams from the MACs
    input  logic [lh_pkg::N_FEED_PORTS-1:0]                       i_feed_rx_tvalid,
    input  logic [lh_pkg::N_FEED_PORTS-1:0][lh_pkg::STREAM_W-1:0] i_feed_rx_tdata,
    input  logic [lh_pkg::N_FEED_PORTS-1:0][  lh_pkg::KEEP_W-1:0] i_feed_rx_tkeep,
    input  logic [lh_pkg::N_FEED_PORTS-1:0]                       i_feed_rx_tlast,
    input  logic [lh_pkg::N_FEED_PORTS-1:0]                       i_feed_rx_tuser,
    input  logic [lh_pkg::N_FEED_PORTS-1:0]                       i_feed_sof_valid,
    input  logic [lh_pkg::N_FEED_PORTS-1:0][  lh_pkg::LANE_W-1:0] i_feed_sof_lane,
    output logic [lh_pkg::N_FEED_PORTS-1:0]                       o_feed_tag_valid,
    output logic [lh_pkg::N_FEED_PORTS-1:0][   lh_pkg::TAG_W-1:0] o_feed_tag,

    // Timing port receive stream
    input logic                        i_tim_rx_tvalid,
    input logic [lh_pkg::STREAM_W-1:0] i_tim_rx_tdata,
    input logic [  lh_pkg::KEEP_W-1:0] i_tim_rx_tkeep,
    input logic                        i_tim_rx_tlast,
    input logic                        i_tim_rx_tuser,
    input logic                        i_tim_sof_valid,
    input logic [  lh_pkg::LANE_W-1:0] i_tim_sof_lane,

    // Timing port transmit stream
    output logic                        o_tim_tx_tvalid,
    input  logic                        i_tim_tx_tready,
    output logic [lh_pkg::STREAM_W-1:0] o_tim_tx_tdata,
    output logic [  lh_pkg::KEEP_W-1:0] o_tim_tx_tkeep,
    output logic                        o_tim_tx_tlast,
    output logic                        o_tim_tx_tuser,
    input  logic                        i_tim_tx_sof_valid,
    input  logic [  lh_pkg::LANE_W-1:0] i_tim_tx_sof_lane,

    // Decode events from the feed handler, one lane per feed port
    input  logic [lh_pkg::N_FEED_PORTS-1:0]                       i_evt_valid,
    output logic [lh_pkg::N_FEED_PORTS-1:0]                       o_evt_ready,
    input  logic [lh_pkg::N_FEED_PORTS-1:0][   lh_pkg::TAG_W-1:0] i_evt_tag,
    input  logic [lh_pkg::N_FEED_PORTS-1:0][lh_pkg::OFFSET_W-1:0] i_evt_end_off,
    input  logic [lh_pkg::N_FEED_PORTS-1:0]                       i_evt_feed,
    input  logic [lh_pkg::N_FEED_PORTS-1:0][   lh_pkg::SEQ_W-1:0] i_evt_seq,
    input  logic [lh_pkg::N_FEED_PORTS-1:0]                       i_evt_winner,

    // Stamps back to the feed handler
    output logic [lh_pkg::N_FEED_PORTS-1:0]                    o_stamp_valid,
    output logic [lh_pkg::N_FEED_PORTS-1:0][lh_pkg::TAG_W-1:0] o_stamp_tag,
    output logic [lh_pkg::N_FEED_PORTS-1:0][lh_pkg::SEQ_W-1:0] o_stamp_seq,
    output logic [lh_pkg::N_FEED_PORTS-1:0][             95:0] o_stamp_time,
    output logic [lh_pkg::N_FEED_PORTS-1:0][              3:0] o_stamp_epoch,
    output logic [lh_pkg::N_FEED_PORTS-1:0][              2:0] o_stamp_flags,

    // AXI4 master for records and descriptors
    output logic                          o_axi_awvalid,
    input  logic                          i_axi_awready,
    output logic [  lh_pkg::AXI_ID_W-1:0] o_axi_awid,
    output logic [lh_pkg::AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [                   7:0] o_axi_awlen,
    output logic [                   2:0] o_axi_awsize,
    output logic [                   1:0] o_axi_awburst,
    output logic                          o_axi_awlock,
    output logic [                   3:0] o_axi_awcache,
    output logic [                   2:0] o_axi_awprot,
    output logic                          o_axi_wvalid,
    input  logic                          i_axi_wready,
    output logic [lh_pkg::AXI_DATA_W-1:0] o_axi_wdata,
    output logic [lh_pkg::AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                          o_axi_wlast,
    input  logic                          i_axi_bvalid,
    output logic                          o_axi_bready,
    input  logic [  lh_pkg::AXI_ID_W-1:0] i_axi_bid,
    input  logic [                   1:0] i_axi_bresp,
    output logic                          o_axi_arvalid,
    input  logic                          i_axi_arready,
    output logic [  lh_pkg::AXI_ID_W-1:0] o_axi_arid,
    output logic [lh_pkg::AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [                   7:0] o_axi_arlen,
    output logic [                   2:0] o_axi_arsize,
    output logic [                   1:0] o_axi_arburst,
    output logic                          o_axi_arlock,
    output logic [                   3:0] o_axi_arcache,
    output logic [                   2:0] o_axi_arprot,
    input  logic                          i_axi_rvalid,
    output logic                          o_axi_rready,
    input  logic [  lh_pkg::AXI_ID_W-1:0] i_axi_rid,
    input  logic [lh_pkg::AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [                   1:0] i_axi_rresp,
    input  logic                          i_axi_rlast,

    // AXI4-Lite register slave
    input  logic                            i_csr_awvalid,
    output logic                            o_csr_awready,
    input  logic [  lh_pkg::CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [                     2:0] i_csr_awprot,
    input  logic                            i_csr_wvalid,
    output logic                            o_csr_wready,
    input  logic [  lh_pkg::CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [lh_pkg::CSR_DATA_W/8-1:0] i_csr_wstrb,
    output logic                            o_csr_bvalid,
    input  logic                            i_csr_bready,
    output logic [                     1:0] o_csr_bresp,
    input  logic                            i_csr_arvalid,
    output logic                            o_csr_arready,
    input  logic [  lh_pkg::CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [                     2:0] i_csr_arprot,
    output logic                            o_csr_rvalid,
    input  logic                            i_csr_rready,
    output logic [  lh_pkg::CSR_DATA_W-1:0] o_csr_rdata,
    output logic [                     1:0] o_csr_rresp,

    // Pulse per second, event input, interrupt
    output logic o_pps,
    input  logic i_ext_event,
    output logic o_irq
);

  import lh_pkg::*;
  import lh_parse_pkg::*;
  import lh_tstx_pkg::*;
  import lh_engine_pkg::*;
  import lh_servo_pkg::*;
  import lh_pps_pkg::*;

  // Time bus
  tod_bus_t tod_bus;
  elapsed_t elapsed;
  tod_cfg_t tod_cfg;
  tod_sts_t tod_sts;

  // Register block outputs and unit status
  logic [31:0] byte_time;
  tsrx_cfg_t [N_PORTS-1:0] tsrx_cfg;
  tsrx_sts_t [N_PORTS-1:0] tsrx_sts;
  stamp_cfg_t [N_FEED_PORTS-1:0] stamp_cfg;
  stamp_sts_t [N_FEED_PORTS-1:0] stamp_sts;
  match_cfg_t [N_FEEDS-1:0] match_cfg;
  match_sts_t [N_FEEDS-1:0] match_sts;
  hist_cfg_t [N_FEEDS-1:0] hist_cfg;
  hist_sts_t [N_FEEDS-1:0] hist_sts;
  dma_cfg_t dma_cfg;
  dma_sts_t dma_sts;

  // SOF table read ports, stamper to receive unit
  logic [N_FEED_PORTS-1:0] sof_rd_en;
  logic [N_FEED_PORTS-1:0][SOF_IDX_W-1:0] sof_rd_idx;
  sof_entry_t [N_FEED_PORTS-1:0] sof_rd_data;
  logic [N_FEED_PORTS-1:0] sof_rd_valid;

  // Events, stamps and lane FIFO heads
  evt_t [N_FEED_PORTS-1:0] evt;
  stamp_t [N_FEED_PORTS-1:0] stamp;
  logic [N_FEED_PORTS-1:0] lane_valid;
  logic [N_FEED_PORTS-1:0] lane_ready;
  smsg_t [N_FEED_PORTS-1:0] lane_msg;

  // Matcher inputs, records and samples
  logic [N_FEEDS-1:0] match_valid;
  logic [N_FEEDS-1:0] match_ready;
  smsg_t [N_FEEDS-1:0] match_msg;
  logic [N_FEEDS-1:0] mrec_valid;
  rec_t [N_FEEDS-1:0] mrec;
  logic [N_FEEDS-1:0][4:0] mrec_level;
  logic [N_FEEDS-1:0] smp_valid;
  hist_smp_t [N_FEEDS-1:0] smp;

  // Histogram dumps
  logic [N_FEEDS-1:0] hrec_valid;
  logic [N_FEEDS-1:0] hrec_ready;
  rec_t [N_FEEDS-1:0] hrec;

  // Timing port receive unit, whose SOF reports go to the PTP parser
  logic timing_sof_info_valid;
  sof_info_t timing_sof_info;
  sof_entry_t timing_sof_rd_data;
  logic timing_sof_rd_valid;
  logic timing_tag_valid;
  logic [TAG_W-1:0] timing_tag;

  // Timing path
  parse_cfg_t parse_cfg;
  parse_sts_t parse_sts;
  tstx_cfg_t tstx_cfg;
  tstx_sts_t tstx_sts;
  engine_cfg_t engine_cfg;
  engine_sts_t engine_sts;
  pdelay_cfg_t pdelay_cfg;
  pdelay_sts_t pdelay_sts;
  servo_cfg_t servo_cfg;
  servo_sts_t servo_sts;
  servo_cmd_t servo_cmd;
  pps_cfg_t pps_cfg;
  pps_sts_t pps_sts;
  logic ptp_msg_valid;
  ptp_msg_t ptp_msg;
  logic dreq_req;
  logic dreq_busy;
  logic dreq_sent_valid;
  logic [PTP_SEQ_W-1:0] dreq_sent_seq;
  logic dreq_done_valid;
  dreq_done_t dreq_done;

  // Peer delay between the engine, the transmitter and the servo
  logic preq_valid;
  logic preq_ready;
  logic resp_valid;
  tx_answer_t resp;
  logic resp_ready;
  logic fup_valid;
  tx_answer_t fup;
  logic fup_ready;
  logic pd_sent_valid;
  tx_kind_e pd_sent_kind;
  logic [PTP_SEQ_W-1:0] pd_sent_seq;
  logic pd_done_valid;
  tx_done_t pd_done;
  logic p2p;
  logic link_valid;
  link_sample_t link;
  logic meas_valid;
  ptp_meas_t meas;

  // Time of day
  lh_tod u_tod (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (tod_cfg),
      .i_servo  (servo_cmd),
      .o_tod    (tod_bus),
      .o_elapsed(elapsed),
      .o_sts    (tod_sts)
  );

  // Feed ports
  for (genvar port = 0; port < N_FEED_PORTS; port++) begin : g_feed
    // Only the timing port reports SOF times to a parser
    // verilator lint_off UNUSEDSIGNAL
    logic sof_info_valid;
    sof_info_t sof_info;
    // verilator lint_on UNUSEDSIGNAL

    lh_ts_rx #(
        .FEED(1)
    ) u_ts_rx (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_tod           (tod_bus),
        .i_byte_time     (byte_time),
        .i_cfg           (tsrx_cfg[port]),
        .i_rx_tvalid     (i_feed_rx_tvalid[port]),
        .i_rx_tdata      (i_feed_rx_tdata[port]),
        .i_rx_tkeep      (i_feed_rx_tkeep[port]),
        .i_rx_tlast      (i_feed_rx_tlast[port]),
        .i_rx_tuser      (i_feed_rx_tuser[port]),
        .i_sof_valid     (i_feed_sof_valid[port]),
        .i_sof_lane      (i_feed_sof_lane[port]),
        .o_tag_valid     (o_feed_tag_valid[port]),
        .o_tag           (o_feed_tag[port]),
        .i_sof_rd_en     (sof_rd_en[port]),
        .i_sof_rd_idx    (sof_rd_idx[port]),
        .o_sof_rd_data   (sof_rd_data[port]),
        .o_sof_rd_valid  (sof_rd_valid[port]),
        .o_sof_info_valid(sof_info_valid),
        .o_sof_info      (sof_info),
        .o_sts           (tsrx_sts[port])
    );

    assign evt[port].tag = i_evt_tag[port];
    assign evt[port].end_off = i_evt_end_off[port];
    assign evt[port].feed = i_evt_feed[port];
    assign evt[port].seq = i_evt_seq[port];
    assign evt[port].winner = i_evt_winner[port];

    lh_msg_stamp u_msg_stamp (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_tod         (tod_bus),
        .i_byte_time   (byte_time),
        .i_cfg         (stamp_cfg[port]),
        .i_evt_valid   (i_evt_valid[port]),
        .o_evt_ready   (o_evt_ready[port]),
        .i_evt         (evt[port]),
        .o_sof_rd_en   (sof_rd_en[port]),
        .o_sof_rd_idx  (sof_rd_idx[port]),
        .i_sof_rd_data (sof_rd_data[port]),
        .i_sof_rd_valid(sof_rd_valid[port]),
        .o_stamp_valid (o_stamp_valid[port]),
        .o_stamp       (stamp[port]),
        .o_msg_valid   (lane_valid[port]),
        .i_msg_ready   (lane_ready[port]),
        .o_msg         (lane_msg[port]),
        .o_sts         (stamp_sts[port])
    );

    assign o_stamp_tag[port]   = stamp[port].tag;
    assign o_stamp_seq[port]   = stamp[port].seq;
    assign o_stamp_time[port]  = stamp[port].stamp;
    assign o_stamp_epoch[port] = stamp[port].epoch;
    assign o_stamp_flags[port] = stamp[port].flags;
  end

  // Timing port receive unit
  lh_ts_rx #(
      .FEED(0)
  ) u_ts_rx_timing (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tod           (tod_bus),
      .i_byte_time     (byte_time),
      .i_cfg           (tsrx_cfg[TIMING_PORT]),
      .i_rx_tvalid     (i_tim_rx_tvalid),
      .i_rx_tdata      (i_tim_rx_tdata),
      .i_rx_tkeep      (i_tim_rx_tkeep),
      .i_rx_tlast      (i_tim_rx_tlast),
      .i_rx_tuser      (i_tim_rx_tuser),
      .i_sof_valid     (i_tim_sof_valid),
      .i_sof_lane      (i_tim_sof_lane),
      .o_tag_valid     (timing_tag_valid),
      .o_tag           (timing_tag),
      .i_sof_rd_en     (1'b0),
      .i_sof_rd_idx    ('0),
      .o_sof_rd_data   (timing_sof_rd_data),
      .o_sof_rd_valid  (timing_sof_rd_valid),
      .o_sof_info_valid(timing_sof_info_valid),
      .o_sof_info      (timing_sof_info),
      .o_sts           (tsrx_sts[TIMING_PORT])
  );

  // Lane heads to the matchers
  lh_lane_route u_lane_route (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_msg_valid(lane_valid),
      .o_msg_ready(lane_ready),
      .i_msg      (lane_msg),
      .o_msg_valid(match_valid),
      .i_msg_ready(match_ready),
      .o_msg      (match_msg)
  );

  // Matchers and histograms, one of each per feed
  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_feed_pair
    lh_ab_match #(
        .FEED(feed)
    ) u_ab_match (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_tod      (tod_bus),
        .i_elapsed  (elapsed),
        .i_cfg      (match_cfg[feed]),
        .i_msg_valid(match_valid[feed]),
        .o_msg_ready(match_ready[feed]),
        .i_msg      (match_msg[feed]),
        .o_rec_valid(mrec_valid[feed]),
        .o_rec      (mrec[feed]),
        .i_rec_level(mrec_level[feed]),
        .o_smp_valid(smp_valid[feed]),
        .o_smp      (smp[feed]),
        .o_sts      (match_sts[feed])
    );

    lh_hist #(
        .FEED(feed)
    ) u_hist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_tod      (tod_bus),
        .i_cfg      (hist_cfg[feed]),
        .i_smp_valid(smp_valid[feed]),
        .i_smp      (smp[feed]),
        .o_rec_valid(hrec_valid[feed]),
        .i_rec_ready(hrec_ready[feed]),
        .o_rec      (hrec[feed]),
        .o_sts      (hist_sts[feed])
    );
  end

  // Record writer
  lh_rec_dma u_rec_dma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tod        (tod_bus),
      .i_cfg        (dma_cfg),
      .i_mrec_valid (mrec_valid),
      .i_mrec       (mrec),
      .o_mrec_level (mrec_level),
      .i_hrec_valid (hrec_valid),
      .o_hrec_ready (hrec_ready),
      .i_hrec       (hrec),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awlock (o_axi_awlock),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arlock (o_axi_arlock),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .o_sts        (dma_sts)
  );

  // Registers
  lh_csr u_csr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_csr_awvalid(i_csr_awvalid),
      .o_csr_awready(o_csr_awready),
      .i_csr_awaddr (i_csr_awaddr),
      .i_csr_awprot (i_csr_awprot),
      .i_csr_wvalid (i_csr_wvalid),
      .o_csr_wready (o_csr_wready),
      .i_csr_wdata  (i_csr_wdata),
      .i_csr_wstrb  (i_csr_wstrb),
      .o_csr_bvalid (o_csr_bvalid),
      .i_csr_bready (i_csr_bready),
      .o_csr_bresp  (o_csr_bresp),
      .i_csr_arvalid(i_csr_arvalid),
      .o_csr_arready(o_csr_arready),
      .i_csr_araddr (i_csr_araddr),
      .i_csr_arprot (i_csr_arprot),
      .o_csr_rvalid (o_csr_rvalid),
      .i_csr_rready (i_csr_rready),
      .o_csr_rdata  (o_csr_rdata),
      .o_csr_rresp  (o_csr_rresp),
      .i_tod        (tod_bus),
      .o_tod_cfg    (tod_cfg),
      .i_tod_sts    (tod_sts),
      .o_byte_time  (byte_time),
      .o_tsrx_cfg   (tsrx_cfg),
      .i_tsrx_sts   (tsrx_sts),
      .o_stamp_cfg  (stamp_cfg),
      .i_stamp_sts  (stamp_sts),
      .o_match_cfg  (match_cfg),
      .i_match_sts  (match_sts),
      .o_hist_cfg   (hist_cfg),
      .i_hist_sts   (hist_sts),
      .o_dma_cfg    (dma_cfg),
      .i_dma_sts    (dma_sts),
      .o_parse_cfg  (parse_cfg),
      .i_parse_sts  (parse_sts),
      .o_tstx_cfg   (tstx_cfg),
      .i_tstx_sts   (tstx_sts),
      .o_engine_cfg (engine_cfg),
      .i_engine_sts (engine_sts),
      .o_pdelay_cfg (pdelay_cfg),
      .i_pdelay_sts (pdelay_sts),
      .o_servo_cfg  (servo_cfg),
      .i_servo_sts  (servo_sts),
      .o_pps_cfg    (pps_cfg),
      .i_pps_sts    (pps_sts),
      .o_irq        (o_irq)
  );

  // PTP parser, engine and Delay_Req transmitter
  lh_ptp_parse u_ptp_parse (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tod           (tod_bus),
      .i_cfg           (parse_cfg),
      .i_rx_tvalid     (i_tim_rx_tvalid),
      .i_rx_tdata      (i_tim_rx_tdata),
      .i_rx_tkeep      (i_tim_rx_tkeep),
      .i_rx_tlast      (i_tim_rx_tlast),
      .i_rx_tuser      (i_tim_rx_tuser),
      .i_sof_info_valid(timing_sof_info_valid),
      .i_sof_info      (timing_sof_info),
      .o_msg_valid     (ptp_msg_valid),
      .o_msg           (ptp_msg),
      .o_sts           (parse_sts)
  );

  lh_ptp_engine u_ptp_engine (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tod            (tod_bus),
      .i_cfg            (engine_cfg),
      .i_own_port       (tstx_cfg.own_port),
      .i_msg_valid      (ptp_msg_valid),
      .i_msg            (ptp_msg),
      .o_dreq_req       (dreq_req),
      .i_dreq_busy      (dreq_busy),
      .i_dreq_sent_valid(dreq_sent_valid),
      .i_dreq_sent_seq  (dreq_sent_seq),
      .i_dreq_done_valid(dreq_done_valid),
      .i_dreq_done      (dreq_done),
      .i_pd_cfg         (pdelay_cfg),
      .o_pd_sts         (pdelay_sts),
      .o_preq_valid     (preq_valid),
      .i_preq_ready     (preq_ready),
      .o_resp_valid     (resp_valid),
      .o_resp           (resp),
      .i_resp_ready     (resp_ready),
      .o_fup_valid      (fup_valid),
      .o_fup            (fup),
      .i_fup_ready      (fup_ready),
      .i_pd_sent_valid  (pd_sent_valid),
      .i_pd_sent_kind   (pd_sent_kind),
      .i_pd_sent_seq    (pd_sent_seq),
      .i_pd_done_valid  (pd_done_valid),
      .i_pd_done        (pd_done),
      .o_p2p            (p2p),
      .o_link_valid     (link_valid),
      .o_link           (link),
      .o_meas_valid     (meas_valid),
      .o_meas           (meas),
      .o_sts            (engine_sts)
  );

  lh_ts_tx u_ts_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tod            (tod_bus),
      .i_byte_time      (byte_time),
      .i_cfg            (tstx_cfg),
      .i_restart        (engine_cfg.restart),
      .i_dreq_req       (dreq_req),
      .o_dreq_busy      (dreq_busy),
      .o_dreq_sent_valid(dreq_sent_valid),
      .o_dreq_sent_seq  (dreq_sent_seq),
      .o_dreq_done_valid(dreq_done_valid),
      .o_dreq_done      (dreq_done),
      .i_pd_log_interval(pdelay_cfg.log_interval),
      .i_preq_valid     (preq_valid),
      .o_preq_ready     (preq_ready),
      .i_resp_valid     (resp_valid),
      .i_resp           (resp),
      .o_resp_ready     (resp_ready),
      .i_fup_valid      (fup_valid),
      .i_fup            (fup),
      .o_fup_ready      (fup_ready),
      .o_pd_sent_valid  (pd_sent_valid),
      .o_pd_sent_kind   (pd_sent_kind),
      .o_pd_sent_seq    (pd_sent_seq),
      .o_pd_done_valid  (pd_done_valid),
      .o_pd_done        (pd_done),
      .o_tx_tvalid      (o_tim_tx_tvalid),
      .i_tx_tready      (i_tim_tx_tready),
      .o_tx_tdata       (o_tim_tx_tdata),
      .o_tx_tkeep       (o_tim_tx_tkeep),
      .o_tx_tlast       (o_tim_tx_tlast),
      .o_tx_tuser       (o_tim_tx_tuser),
      .i_tx_sof_valid   (i_tim_tx_sof_valid),
      .i_tx_sof_lane    (i_tim_tx_sof_lane),
      .o_sts            (tstx_sts)
  );

  // Servo
  lh_servo u_servo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tod       (tod_bus),
      .i_tod_sts   (tod_sts),
      .i_cfg       (servo_cfg),
      .i_restart   (engine_cfg.restart),
      .i_p2p       (p2p),
      .i_link_valid(link_valid),
      .i_link      (link),
      .i_meas_valid(meas_valid),
      .i_meas      (meas),
      .o_cmd       (servo_cmd),
      .o_sts       (servo_sts)
  );

  // Pulse per second and event capture
  lh_pps u_pps (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tod      (tod_bus),
      .i_addend   (tod_sts.addend),
      .i_cfg      (pps_cfg),
      .i_locked   (servo_sts.locked),
      .i_ext_event(i_ext_event),
      .o_pps      (o_pps),
      .o_sts      (pps_sts)
  );

  // The timing port has no stamper, so its tag and SOF table outputs stay open
  // verilator lint_off UNUSEDSIGNAL
  logic unused_timing;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_timing = ^{timing_tag_valid, timing_tag, timing_sof_rd_data, timing_sof_rd_valid};

`ifndef SYNTHESIS
  // Integration checks: a stamp for every accepted event after the fixed latency, and no event taken in a cycle
  // that follows a reset edge while reset is still low
  for (genvar lane = 0; lane < N_FEED_PORTS; lane++) begin : g_check
    a_stamp_per_event :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        (i_evt_valid[lane] && o_evt_ready[lane]) |-> ##STAMP_LATENCY o_stamp_valid[lane]);
    a_no_event_in_reset :
    assert property (@(posedge i_clk) (!i_rst_n ##1 !i_rst_n) |-> !o_evt_ready[lane]);
  end

  // Every valid output and every ready of the event and register ports is low in each reset cycle
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(|o_feed_tag_valid) && !o_tim_tx_tvalid && !(|o_stamp_valid)
      && !o_axi_awvalid && !o_axi_wvalid && !o_axi_arvalid && !o_csr_bvalid && !o_csr_rvalid && !(|o_evt_ready)
      && !o_csr_awready && !o_csr_wready && !o_csr_arready);
`endif

endmodule
