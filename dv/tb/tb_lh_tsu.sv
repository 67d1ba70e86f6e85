// Top-level harness: clock, lh_tsu, and flat per-port signals for the cocotb drivers
`timescale 1ns / 1ps

module tb_lh_tsu;

  import lh_pkg::*;

  // Clock and reset
  //
  // Both start low. In Verilator each port copy of clk starts from its own random value, and cocotb's first writes
  // only land after the first evaluation, so a clk that started high gave some units a rising edge at time 0 with
  // rst_n still random and their assertions live.
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // In Verilator the values read by cocotb at a rising edge of a clock made inside the model are the ones after
  // the edge, so drivers that sample ready at the edge see each handshake one cycle late. A Verilator run defines
  // LH_EXTERNAL_CLOCK and lets the test start a 3 ns clock on clk instead.
`ifndef LH_EXTERNAL_CLOCK
  always #1.5 clk = ~clk;
`endif

  // Feed receive streams and PCS sidebands
  logic                                  feed0_rx_tvalid;
  logic [    STREAM_W-1:0]               feed0_rx_tdata;
  logic [      KEEP_W-1:0]               feed0_rx_tkeep;
  logic                                  feed0_rx_tlast;
  logic                                  feed0_rx_tuser;
  logic                                  feed0_sof_valid;
  logic [      LANE_W-1:0]               feed0_sof_lane;
  logic                                  feed0_tag_valid;
  logic [       TAG_W-1:0]               feed0_tag;

  logic                                  feed1_rx_tvalid;
  logic [    STREAM_W-1:0]               feed1_rx_tdata;
  logic [      KEEP_W-1:0]               feed1_rx_tkeep;
  logic                                  feed1_rx_tlast;
  logic                                  feed1_rx_tuser;
  logic                                  feed1_sof_valid;
  logic [      LANE_W-1:0]               feed1_sof_lane;
  logic                                  feed1_tag_valid;
  logic [       TAG_W-1:0]               feed1_tag;

  logic                                  feed2_rx_tvalid;
  logic [    STREAM_W-1:0]               feed2_rx_tdata;
  logic [      KEEP_W-1:0]               feed2_rx_tkeep;
  logic                                  feed2_rx_tlast;
  logic                                  feed2_rx_tuser;
  logic                                  feed2_sof_valid;
  logic [      LANE_W-1:0]               feed2_sof_lane;
  logic                                  feed2_tag_valid;
  logic [       TAG_W-1:0]               feed2_tag;

  logic                                  feed3_rx_tvalid;
  logic [    STREAM_W-1:0]               feed3_rx_tdata;
  logic [      KEEP_W-1:0]               feed3_rx_tkeep;
  logic                                  feed3_rx_tlast;
  logic                                  feed3_rx_tuser;
  logic                                  feed3_sof_valid;
  logic [      LANE_W-1:0]               feed3_sof_lane;
  logic                                  feed3_tag_valid;
  logic [       TAG_W-1:0]               feed3_tag;

  // Timing port
  logic                                  tim_rx_tvalid;
  logic [    STREAM_W-1:0]               tim_rx_tdata;
  logic [      KEEP_W-1:0]               tim_rx_tkeep;
  logic                                  tim_rx_tlast;
  logic                                  tim_rx_tuser;
  logic                                  tim_sof_valid;
  logic [      LANE_W-1:0]               tim_sof_lane;

  logic                                  tim_tx_tvalid;
  logic                                  tim_tx_tready;
  logic [    STREAM_W-1:0]               tim_tx_tdata;
  logic [      KEEP_W-1:0]               tim_tx_tkeep;
  logic                                  tim_tx_tlast;
  logic                                  tim_tx_tuser;
  logic                                  tim_tx_sof_valid;
  logic [      LANE_W-1:0]               tim_tx_sof_lane;

  // Decode events, one lane per feed port
  logic                                  evt0_valid;
  logic                                  evt0_ready;
  logic [       TAG_W-1:0]               evt0_tag;
  logic [    OFFSET_W-1:0]               evt0_end_off;
  logic                                  evt0_feed;
  logic [       SEQ_W-1:0]               evt0_seq;
  logic                                  evt0_winner;

  logic                                  evt1_valid;
  logic                                  evt1_ready;
  logic [       TAG_W-1:0]               evt1_tag;
  logic [    OFFSET_W-1:0]               evt1_end_off;
  logic                                  evt1_feed;
  logic [       SEQ_W-1:0]               evt1_seq;
  logic                                  evt1_winner;

  logic                                  evt2_valid;
  logic                                  evt2_ready;
  logic [       TAG_W-1:0]               evt2_tag;
  logic [    OFFSET_W-1:0]               evt2_end_off;
  logic                                  evt2_feed;
  logic [       SEQ_W-1:0]               evt2_seq;
  logic                                  evt2_winner;

  logic                                  evt3_valid;
  logic                                  evt3_ready;
  logic [       TAG_W-1:0]               evt3_tag;
  logic [    OFFSET_W-1:0]               evt3_end_off;
  logic                                  evt3_feed;
  logic [       SEQ_W-1:0]               evt3_seq;
  logic                                  evt3_winner;

  // Stamps
  logic                                  stamp0_valid;
  logic [       TAG_W-1:0]               stamp0_tag;
  logic [       SEQ_W-1:0]               stamp0_seq;
  logic [            95:0]               stamp0_time;
  logic [             3:0]               stamp0_epoch;
  logic [             2:0]               stamp0_flags;

  logic                                  stamp1_valid;
  logic [       TAG_W-1:0]               stamp1_tag;
  logic [       SEQ_W-1:0]               stamp1_seq;
  logic [            95:0]               stamp1_time;
  logic [             3:0]               stamp1_epoch;
  logic [             2:0]               stamp1_flags;

  logic                                  stamp2_valid;
  logic [       TAG_W-1:0]               stamp2_tag;
  logic [       SEQ_W-1:0]               stamp2_seq;
  logic [            95:0]               stamp2_time;
  logic [             3:0]               stamp2_epoch;
  logic [             2:0]               stamp2_flags;

  logic                                  stamp3_valid;
  logic [       TAG_W-1:0]               stamp3_tag;
  logic [       SEQ_W-1:0]               stamp3_seq;
  logic [            95:0]               stamp3_time;
  logic [             3:0]               stamp3_epoch;
  logic [             2:0]               stamp3_flags;

  // AXI4 master towards the memory model
  logic                                  axi_awvalid;
  logic                                  axi_awready;
  logic [    AXI_ID_W-1:0]               axi_awid;
  logic [  AXI_ADDR_W-1:0]               axi_awaddr;
  logic [             7:0]               axi_awlen;
  logic [             2:0]               axi_awsize;
  logic [             1:0]               axi_awburst;
  logic                                  axi_awlock;
  logic [             3:0]               axi_awcache;
  logic [             2:0]               axi_awprot;
  logic                                  axi_wvalid;
  logic                                  axi_wready;
  logic [  AXI_DATA_W-1:0]               axi_wdata;
  logic [  AXI_STRB_W-1:0]               axi_wstrb;
  logic                                  axi_wlast;
  logic                                  axi_bvalid;
  logic                                  axi_bready;
  logic [    AXI_ID_W-1:0]               axi_bid;
  logic [             1:0]               axi_bresp;
  logic                                  axi_arvalid;
  logic                                  axi_arready;
  logic [    AXI_ID_W-1:0]               axi_arid;
  logic [  AXI_ADDR_W-1:0]               axi_araddr;
  logic [             7:0]               axi_arlen;
  logic [             2:0]               axi_arsize;
  logic [             1:0]               axi_arburst;
  logic                                  axi_arlock;
  logic [             3:0]               axi_arcache;
  logic [             2:0]               axi_arprot;
  logic                                  axi_rvalid;
  logic                                  axi_rready;
  logic [    AXI_ID_W-1:0]               axi_rid;
  logic [  AXI_DATA_W-1:0]               axi_rdata;
  logic [             1:0]               axi_rresp;
  logic                                  axi_rlast;

  // AXI4-Lite register port
  logic                                  csr_awvalid;
  logic                                  csr_awready;
  logic [  CSR_ADDR_W-1:0]               csr_awaddr;
  logic [             2:0]               csr_awprot;
  logic                                  csr_wvalid;
  logic                                  csr_wready;
  logic [  CSR_DATA_W-1:0]               csr_wdata;
  logic [CSR_DATA_W/8-1:0]               csr_wstrb;
  logic                                  csr_bvalid;
  logic                                  csr_bready;
  logic [             1:0]               csr_bresp;
  logic                                  csr_arvalid;
  logic                                  csr_arready;
  logic [  CSR_ADDR_W-1:0]               csr_araddr;
  logic [             2:0]               csr_arprot;
  logic                                  csr_rvalid;
  logic                                  csr_rready;
  logic [  CSR_DATA_W-1:0]               csr_rdata;
  logic [             1:0]               csr_rresp;

  // Pins
  logic                                  pps;
  logic                                  ext_event;
  logic                                  irq;

  // Per-port signals gathered into the top's packed arrays
  logic [N_FEED_PORTS-1:0]               feed_rx_tvalid;
  logic [N_FEED_PORTS-1:0][STREAM_W-1:0] feed_rx_tdata;
  logic [N_FEED_PORTS-1:0][  KEEP_W-1:0] feed_rx_tkeep;
  logic [N_FEED_PORTS-1:0]               feed_rx_tlast;
  logic [N_FEED_PORTS-1:0]               feed_rx_tuser;
  logic [N_FEED_PORTS-1:0]               feed_sof_valid;
  logic [N_FEED_PORTS-1:0][  LANE_W-1:0] feed_sof_lane;
  logic [N_FEED_PORTS-1:0]               feed_tag_valid;
  logic [N_FEED_PORTS-1:0][   TAG_W-1:0] feed_tag;
  logic [N_FEED_PORTS-1:0]               evt_valid;
  logic [N_FEED_PORTS-1:0]               evt_ready;
  logic [N_FEED_PORTS-1:0][   TAG_W-1:0] evt_tag;
  logic [N_FEED_PORTS-1:0][OFFSET_W-1:0] evt_end_off;
  logic [N_FEED_PORTS-1:0]               evt_feed;
  logic [N_FEED_PORTS-1:0][   SEQ_W-1:0] evt_seq;
  logic [N_FEED_PORTS-1:0]               evt_winner;
  logic [N_FEED_PORTS-1:0]               stamp_valid;
  logic [N_FEED_PORTS-1:0][   TAG_W-1:0] stamp_tag;
  logic [N_FEED_PORTS-1:0][   SEQ_W-1:0] stamp_seq;
  logic [N_FEED_PORTS-1:0][        95:0] stamp_time;
  logic [N_FEED_PORTS-1:0][         3:0] stamp_epoch;
  logic [N_FEED_PORTS-1:0][         2:0] stamp_flags;

  assign feed_rx_tvalid  = {feed3_rx_tvalid, feed2_rx_tvalid, feed1_rx_tvalid, feed0_rx_tvalid};
  assign feed_rx_tdata   = {feed3_rx_tdata, feed2_rx_tdata, feed1_rx_tdata, feed0_rx_tdata};
  assign feed_rx_tkeep   = {feed3_rx_tkeep, feed2_rx_tkeep, feed1_rx_tkeep, feed0_rx_tkeep};
  assign feed_rx_tlast   = {feed3_rx_tlast, feed2_rx_tlast, feed1_rx_tlast, feed0_rx_tlast};
  assign feed_rx_tuser   = {feed3_rx_tuser, feed2_rx_tuser, feed1_rx_tuser, feed0_rx_tuser};
  assign feed_sof_valid  = {feed3_sof_valid, feed2_sof_valid, feed1_sof_valid, feed0_sof_valid};
  assign feed_sof_lane   = {feed3_sof_lane, feed2_sof_lane, feed1_sof_lane, feed0_sof_lane};

  assign feed0_tag_valid = feed_tag_valid[0];
  assign feed1_tag_valid = feed_tag_valid[1];
  assign feed2_tag_valid = feed_tag_valid[2];
  assign feed3_tag_valid = feed_tag_valid[3];
  assign feed0_tag       = feed_tag[0];
  assign feed1_tag       = feed_tag[1];
  assign feed2_tag       = feed_tag[2];
  assign feed3_tag       = feed_tag[3];

  assign evt_valid       = {evt3_valid, evt2_valid, evt1_valid, evt0_valid};
  assign evt_tag         = {evt3_tag, evt2_tag, evt1_tag, evt0_tag};
  assign evt_end_off     = {evt3_end_off, evt2_end_off, evt1_end_off, evt0_end_off};
  assign evt_feed        = {evt3_feed, evt2_feed, evt1_feed, evt0_feed};
  assign evt_seq         = {evt3_seq, evt2_seq, evt1_seq, evt0_seq};
  assign evt_winner      = {evt3_winner, evt2_winner, evt1_winner, evt0_winner};

  assign evt0_ready      = evt_ready[0];
  assign evt1_ready      = evt_ready[1];
  assign evt2_ready      = evt_ready[2];
  assign evt3_ready      = evt_ready[3];

  assign stamp0_valid    = stamp_valid[0];
  assign stamp1_valid    = stamp_valid[1];
  assign stamp2_valid    = stamp_valid[2];
  assign stamp3_valid    = stamp_valid[3];
  assign stamp0_tag      = stamp_tag[0];
  assign stamp1_tag      = stamp_tag[1];
  assign stamp2_tag      = stamp_tag[2];
  assign stamp3_tag      = stamp_tag[3];
  assign stamp0_seq      = stamp_seq[0];
  assign stamp1_seq      = stamp_seq[1];
  assign stamp2_seq      = stamp_seq[2];
  assign stamp3_seq      = stamp_seq[3];
  assign stamp0_time     = stamp_time[0];
  assign stamp1_time     = stamp_time[1];
  assign stamp2_time     = stamp_time[2];
  assign stamp3_time     = stamp_time[3];
  assign stamp0_epoch    = stamp_epoch[0];
  assign stamp1_epoch    = stamp_epoch[1];
  assign stamp2_epoch    = stamp_epoch[2];
  assign stamp3_epoch    = stamp_epoch[3];
  assign stamp0_flags    = stamp_flags[0];
  assign stamp1_flags    = stamp_flags[1];
  assign stamp2_flags    = stamp_flags[2];
  assign stamp3_flags    = stamp_flags[3];

  // Activity flags for the cocotb monitors, which sleep while their flag is low. Each term is also 1 for X or Z,
  // so that an unknown value wakes its monitor.
  logic tb_active;
  logic tb_tim_tx_active;

  assign tb_active = (rst_n !== 1'b1) || ((|{csr_awvalid, csr_wvalid, csr_arvalid, csr_rvalid, feed_tag_valid,
                                              evt_valid, stamp_valid}) !== 1'b0);
  assign tb_tim_tx_active = tim_tx_tvalid !== 1'b0;

  // Design under test
  lh_tsu dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_feed_rx_tvalid  (feed_rx_tvalid),
      .i_feed_rx_tdata   (feed_rx_tdata),
      .i_feed_rx_tkeep   (feed_rx_tkeep),
      .i_feed_rx_tlast   (feed_rx_tlast),
      .i_feed_rx_tuser   (feed_rx_tuser),
      .i_feed_sof_valid  (feed_sof_valid),
      .i_feed_sof_lane   (feed_sof_lane),
      .o_feed_tag_valid  (feed_tag_valid),
      .o_feed_tag        (feed_tag),
      .i_tim_rx_tvalid   (tim_rx_tvalid),
      .i_tim_rx_tdata    (tim_rx_tdata),
      .i_tim_rx_tkeep    (tim_rx_tkeep),
      .i_tim_rx_tlast    (tim_rx_tlast),
      .i_tim_rx_tuser    (tim_rx_tuser),
      .i_tim_sof_valid   (tim_sof_valid),
      .i_tim_sof_lane    (tim_sof_lane),
      .o_tim_tx_tvalid   (tim_tx_tvalid),
      .i_tim_tx_tready   (tim_tx_tready),
      .o_tim_tx_tdata    (tim_tx_tdata),
      .o_tim_tx_tkeep    (tim_tx_tkeep),
      .o_tim_tx_tlast    (tim_tx_tlast),
      .o_tim_tx_tuser    (tim_tx_tuser),
      .i_tim_tx_sof_valid(tim_tx_sof_valid),
      .i_tim_tx_sof_lane (tim_tx_sof_lane),
      .i_evt_valid       (evt_valid),
      .o_evt_ready       (evt_ready),
      .i_evt_tag         (evt_tag),
      .i_evt_end_off     (evt_end_off),
      .i_evt_feed        (evt_feed),
      .i_evt_seq         (evt_seq),
      .i_evt_winner      (evt_winner),
      .o_stamp_valid     (stamp_valid),
      .o_stamp_tag       (stamp_tag),
      .o_stamp_seq       (stamp_seq),
      .o_stamp_time      (stamp_time),
      .o_stamp_epoch     (stamp_epoch),
      .o_stamp_flags     (stamp_flags),
      .o_axi_awvalid     (axi_awvalid),
      .i_axi_awready     (axi_awready),
      .o_axi_awid        (axi_awid),
      .o_axi_awaddr      (axi_awaddr),
      .o_axi_awlen       (axi_awlen),
      .o_axi_awsize      (axi_awsize),
      .o_axi_awburst     (axi_awburst),
      .o_axi_awlock      (axi_awlock),
      .o_axi_awcache     (axi_awcache),
      .o_axi_awprot      (axi_awprot),
      .o_axi_wvalid      (axi_wvalid),
      .i_axi_wready      (axi_wready),
      .o_axi_wdata       (axi_wdata),
      .o_axi_wstrb       (axi_wstrb),
      .o_axi_wlast       (axi_wlast),
      .i_axi_bvalid      (axi_bvalid),
      .o_axi_bready      (axi_bready),
      .i_axi_bid         (axi_bid),
      .i_axi_bresp       (axi_bresp),
      .o_axi_arvalid     (axi_arvalid),
      .i_axi_arready     (axi_arready),
      .o_axi_arid        (axi_arid),
      .o_axi_araddr      (axi_araddr),
      .o_axi_arlen       (axi_arlen),
      .o_axi_arsize      (axi_arsize),
      .o_axi_arburst     (axi_arburst),
      .o_axi_arlock      (axi_arlock),
      .o_axi_arcache     (axi_arcache),
      .o_axi_arprot      (axi_arprot),
      .i_axi_rvalid      (axi_rvalid),
      .o_axi_rready      (axi_rready),
      .i_axi_rid         (axi_rid),
      .i_axi_rdata       (axi_rdata),
      .i_axi_rresp       (axi_rresp),
      .i_axi_rlast       (axi_rlast),
      .i_csr_awvalid     (csr_awvalid),
      .o_csr_awready     (csr_awready),
      .i_csr_awaddr      (csr_awaddr),
      .i_csr_awprot      (csr_awprot),
      .i_csr_wvalid      (csr_wvalid),
      .o_csr_wready      (csr_wready),
      .i_csr_wdata       (csr_wdata),
      .i_csr_wstrb       (csr_wstrb),
      .o_csr_bvalid      (csr_bvalid),
      .i_csr_bready      (csr_bready),
      .o_csr_bresp       (csr_bresp),
      .i_csr_arvalid     (csr_arvalid),
      .o_csr_arready     (csr_arready),
      .i_csr_araddr      (csr_araddr),
      .i_csr_arprot      (csr_arprot),
      .o_csr_rvalid      (csr_rvalid),
      .i_csr_rready      (csr_rready),
      .o_csr_rdata       (csr_rdata),
      .o_csr_rresp       (csr_rresp),
      .o_pps             (pps),
      .i_ext_event       (ext_event),
      .o_irq             (irq)
  );

endmodule
