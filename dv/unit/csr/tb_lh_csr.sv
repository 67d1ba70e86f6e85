// Register block harness: clock, lh_csr, and flat vectors for the unit structures
`timescale 1ns / 1ps

module tb_lh_csr;

  import lh_pkg::*;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // AXI4-Lite
  logic                                       csr_awvalid;
  logic                                       csr_awready;
  logic [                     CSR_ADDR_W-1:0] csr_awaddr;
  logic [                                2:0] csr_awprot;
  logic                                       csr_wvalid;
  logic                                       csr_wready;
  logic [                     CSR_DATA_W-1:0] csr_wdata;
  logic [                   CSR_DATA_W/8-1:0] csr_wstrb;
  logic                                       csr_bvalid;
  logic                                       csr_bready;
  logic [                                1:0] csr_bresp;
  logic                                       csr_arvalid;
  logic                                       csr_arready;
  logic [                     CSR_ADDR_W-1:0] csr_araddr;
  logic [                                2:0] csr_arprot;
  logic                                       csr_rvalid;
  logic                                       csr_rready;
  logic [                     CSR_DATA_W-1:0] csr_rdata;
  logic [                                1:0] csr_rresp;

  // Unit side, driven and read by the test as flat vectors
  logic [               $bits(tod_bus_t)-1:0] tod;
  logic [               $bits(tod_cfg_t)-1:0] tod_cfg;
  logic [               $bits(tod_sts_t)-1:0] tod_sts;
  logic [                               31:0] byte_time;
  logic [      N_PORTS*$bits(tsrx_cfg_t)-1:0] tsrx_cfg;
  logic [      N_PORTS*$bits(tsrx_sts_t)-1:0] tsrx_sts;
  logic [N_FEED_PORTS*$bits(stamp_cfg_t)-1:0] stamp_cfg;
  logic [N_FEED_PORTS*$bits(stamp_sts_t)-1:0] stamp_sts;
  logic [     N_FEEDS*$bits(match_cfg_t)-1:0] match_cfg;
  logic [     N_FEEDS*$bits(match_sts_t)-1:0] match_sts;
  logic [      N_FEEDS*$bits(hist_cfg_t)-1:0] hist_cfg;
  logic [      N_FEEDS*$bits(hist_sts_t)-1:0] hist_sts;
  logic [               $bits(dma_cfg_t)-1:0] dma_cfg;
  logic [               $bits(dma_sts_t)-1:0] dma_sts;
  logic [             $bits(lh_parse_pkg::parse_cfg_t)-1:0] parse_cfg;
  logic [             $bits(lh_parse_pkg::parse_sts_t)-1:0] parse_sts;
  logic [             $bits(lh_tstx_pkg::tstx_cfg_t)-1:0] tstx_cfg;
  logic [             $bits(lh_tstx_pkg::tstx_sts_t)-1:0] tstx_sts;
  logic [             $bits(lh_engine_pkg::engine_cfg_t)-1:0] engine_cfg;
  logic [             $bits(lh_engine_pkg::engine_sts_t)-1:0] engine_sts;
  logic [             $bits(lh_servo_pkg::servo_cfg_t)-1:0] servo_cfg;
  logic [             $bits(lh_servo_pkg::servo_sts_t)-1:0] servo_sts;
  logic [             $bits(lh_pps_pkg::pps_cfg_t)-1:0] pps_cfg;
  logic [             $bits(lh_pps_pkg::pps_sts_t)-1:0] pps_sts;
  logic [             $bits(lh_engine_pkg::pdelay_cfg_t)-1:0] pdelay_cfg;
  logic [             $bits(lh_engine_pkg::pdelay_sts_t)-1:0] pdelay_sts;
  logic                                       irq;

  // Transmitter and servo fields that the peer delay group shows. The frame counters are packed from bit 0 up in
  // register order: Pdelay_Req, Pdelay_Resp, Follow_Up, abandoned.
  logic [                               15:0] tstx_next_pd_seq;
  logic [                             4*32-1:0] tstx_pd_cnt;
  logic [                               31:0] servo_cnt_link;
  logic [                               31:0] servo_cnt_link_drop;
  lh_tstx_pkg::tstx_sts_t                     tstx_sts_fields;
  lh_servo_pkg::servo_sts_t                   servo_sts_fields;

  // The other timing-path status stays quiet here; those groups are tested at the top level
  assign parse_sts = '0;
  assign engine_sts = '0;
  assign pps_sts = '0;

  always_comb begin
    tstx_sts_fields = '0;
    tstx_sts_fields.next_pd_seq = tstx_next_pd_seq;
    tstx_sts_fields.cnt_pd_req_frames = tstx_pd_cnt[31:0];
    tstx_sts_fields.cnt_pd_resp_frames = tstx_pd_cnt[63:32];
    tstx_sts_fields.cnt_pd_fup_frames = tstx_pd_cnt[95:64];
    tstx_sts_fields.cnt_pd_abandoned = tstx_pd_cnt[127:96];
    servo_sts_fields = '0;
    servo_sts_fields.cnt_link = servo_cnt_link;
    servo_sts_fields.cnt_link_drop = servo_cnt_link_drop;
  end

  assign tstx_sts = tstx_sts_fields;
  assign servo_sts = servo_sts_fields;

  lh_csr dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_csr_awvalid(csr_awvalid),
      .o_csr_awready(csr_awready),
      .i_csr_awaddr (csr_awaddr),
      .i_csr_awprot (csr_awprot),
      .i_csr_wvalid (csr_wvalid),
      .o_csr_wready (csr_wready),
      .i_csr_wdata  (csr_wdata),
      .i_csr_wstrb  (csr_wstrb),
      .o_csr_bvalid (csr_bvalid),
      .i_csr_bready (csr_bready),
      .o_csr_bresp  (csr_bresp),
      .i_csr_arvalid(csr_arvalid),
      .o_csr_arready(csr_arready),
      .i_csr_araddr (csr_araddr),
      .i_csr_arprot (csr_arprot),
      .o_csr_rvalid (csr_rvalid),
      .i_csr_rready (csr_rready),
      .o_csr_rdata  (csr_rdata),
      .o_csr_rresp  (csr_rresp),
      .i_tod        (tod),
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
      .o_tstx_cfg  (tstx_cfg),
      .i_tstx_sts  (tstx_sts),
      .o_engine_cfg  (engine_cfg),
      .i_engine_sts  (engine_sts),
      .o_servo_cfg  (servo_cfg),
      .i_servo_sts  (servo_sts),
      .o_pps_cfg  (pps_cfg),
      .i_pps_sts  (pps_sts),
      .o_pdelay_cfg (pdelay_cfg),
      .i_pdelay_sts (pdelay_sts),
      .o_irq        (irq)
  );

endmodule
