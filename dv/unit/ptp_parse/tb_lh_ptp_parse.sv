// Testbench harness of lh_ptp_parse and its register group: clock, flattened ports and cycle watchdog
module tb_lh_ptp_parse;
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_parse_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;

  logic                         clk;
  logic                         rst_n;

  // Register access
  logic                         csr_wr_en;
  logic        [CSR_ADDR_W-1:0] csr_wr_addr;
  logic        [CSR_DATA_W-1:0] csr_wr_data;
  logic        [    STRB_W-1:0] csr_wr_strb;
  logic                         csr_rd_en;
  logic        [CSR_ADDR_W-1:0] csr_rd_addr;
  logic        [CSR_DATA_W-1:0] csr_rd_data;
  logic                         cfg_l2_en;
  logic                         cfg_ipv4_en;
  logic                         cfg_ipv6_en;

  // Timing receive stream and SOF report
  logic                         rx_tvalid;
  logic        [  STREAM_W-1:0] rx_tdata;
  logic        [    KEEP_W-1:0] rx_tkeep;
  logic                         rx_tlast;
  logic                         rx_tuser;
  logic                         sof_info_valid;
  logic        [          47:0] sof_info_sec;
  logic        [          31:0] sof_info_ns;
  logic        [          15:0] sof_info_subns;
  logic        [           3:0] sof_info_epoch;
  logic                         sof_info_ok;
  logic        [     TAG_W-1:0] sof_info_tag;

  // Descriptor, flattened
  logic                         msg_valid;
  logic        [           3:0] msg_type;
  logic        [           3:0] msg_version;
  logic        [          15:0] msg_len;
  logic        [           7:0] msg_domain;
  logic        [          15:0] msg_flags;
  logic        [          63:0] msg_correction;
  logic        [ PORT_ID_W-1:0] msg_src_port;
  logic        [          15:0] msg_seq_id;
  logic        [           7:0] msg_log_interval;
  logic        [          47:0] msg_body_sec;
  logic        [          31:0] msg_body_ns;
  logic        [ PORT_ID_W-1:0] msg_req_port;
  logic        [          47:0] msg_sof_sec;
  logic        [          31:0] msg_sof_ns;
  logic        [          15:0] msg_sof_subns;
  logic        [           3:0] msg_sof_epoch;
  logic                         msg_sof_ok;

  // Status, flattened
  logic        [     CNT_W-1:0] cnt_frames;
  logic        [     CNT_W-1:0] cnt_sync;
  logic        [     CNT_W-1:0] cnt_follow_up;
  logic        [     CNT_W-1:0] cnt_delay_resp;
  logic        [     CNT_W-1:0] cnt_mac_err;
  logic        [     CNT_W-1:0] cnt_truncated;
  logic        [     CNT_W-1:0] cnt_version;
  logic        [     CNT_W-1:0] cnt_bad_ns;
  logic        [     CNT_W-1:0] cnt_fragment;
  logic        [     CNT_W-1:0] cnt_ipv6_ext;
  logic        [     CNT_W-1:0] cnt_non_ptp;
  logic        [     CNT_W-1:0] cnt_announce;
  logic        [     CNT_W-1:0] cnt_signaling;
  logic        [     CNT_W-1:0] cnt_management;
  logic        [     CNT_W-1:0] cnt_pdelay;
  logic        [     CNT_W-1:0] cnt_other_type;
  logic                         evt_drop;

  tod_bus_t                     tod;
  csr_wr_t                      csr_wr;
  csr_rd_t                      csr_rd;
  parse_cfg_t                   cfg;
  sof_info_t                    sof_info;
  ptp_msg_t                     msg;
  parse_sts_t                   sts;

  int unsigned                  cycles;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  assign tod = '0;

  always_comb begin
    csr_wr.en = csr_wr_en;
    csr_wr.addr = csr_wr_addr;
    csr_wr.data = csr_wr_data;
    csr_wr.strb = csr_wr_strb;
    csr_rd.en = csr_rd_en;
    csr_rd.addr = csr_rd_addr;
    sof_info.sof = {sof_info_sec, sof_info_ns, sof_info_subns};
    sof_info.epoch = sof_info_epoch;
    sof_info.ok = sof_info_ok;
    sof_info.tag = sof_info_tag;
  end

  lh_csr_parse u_csr (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_wr     (csr_wr),
      .i_rd     (csr_rd),
      .o_rd_data(csr_rd_data),
      .o_cfg    (cfg),
      .i_sts    (sts)
  );

  assign cfg_l2_en   = cfg.l2_en;
  assign cfg_ipv4_en = cfg.ipv4_en;
  assign cfg_ipv6_en = cfg.ipv6_en;

  lh_ptp_parse dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tod           (tod),
      .i_cfg           (cfg),
      .i_rx_tvalid     (rx_tvalid),
      .i_rx_tdata      (rx_tdata),
      .i_rx_tkeep      (rx_tkeep),
      .i_rx_tlast      (rx_tlast),
      .i_rx_tuser      (rx_tuser),
      .i_sof_info_valid(sof_info_valid),
      .i_sof_info      (sof_info),
      .o_msg_valid     (msg_valid),
      .o_msg           (msg),
      .o_sts           (sts)
  );

  assign msg_type = msg.msg_type;
  assign msg_version = msg.version;
  assign msg_len = msg.msg_len;
  assign msg_domain = msg.domain;
  assign msg_flags = msg.flags;
  assign msg_correction = msg.correction;
  assign msg_src_port = msg.src_port;
  assign msg_seq_id = msg.seq_id;
  assign msg_log_interval = msg.log_interval;
  assign msg_body_sec = msg.body_sec;
  assign msg_body_ns = msg.body_ns;
  assign msg_req_port = msg.req_port;
  assign msg_sof_sec = msg.sof.sec;
  assign msg_sof_ns = msg.sof.ns;
  assign msg_sof_subns = msg.sof.subns;
  assign msg_sof_epoch = msg.sof_epoch;
  assign msg_sof_ok = msg.sof_ok;

  assign cnt_frames = sts.cnt_frames;
  assign cnt_sync = sts.cnt_sync;
  assign cnt_follow_up = sts.cnt_follow_up;
  assign cnt_delay_resp = sts.cnt_delay_resp;
  assign cnt_mac_err = sts.cnt_mac_err;
  assign cnt_truncated = sts.cnt_truncated;
  assign cnt_version = sts.cnt_version;
  assign cnt_bad_ns = sts.cnt_bad_ns;
  assign cnt_fragment = sts.cnt_fragment;
  assign cnt_ipv6_ext = sts.cnt_ipv6_ext;
  assign cnt_non_ptp = sts.cnt_non_ptp;
  assign cnt_announce = sts.cnt_announce;
  assign cnt_signaling = sts.cnt_signaling;
  assign cnt_management = sts.cnt_management;
  assign cnt_pdelay = sts.cnt_pdelay;
  assign cnt_other_type = sts.cnt_other_type;
  assign evt_drop = sts.evt_drop;

  // Cycle watchdog over the whole run
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

endmodule
