// Harness for the record writer tests: clock, time bus, flattened configuration and status
module tb_lh_rec_dma;

  import lh_pkg::*;

  logic i_clk = 1'b0;
  logic i_rst_n;

  always #1.5 i_clk = ~i_clk;

  // Time bus: 3 ns per cycle from zero, driven by the harness
  logic [31:0] cycle_ns_r;
  tod_bus_t tod;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_ns_r <= '0;
    end else begin
      cycle_ns_r <= cycle_ns_r + 32'd3;
    end
  end

  always_comb begin
    tod = '0;
    tod[$bits(tod_bus_t)-1-:$bits(ts_t)] = {48'd5, cycle_ns_r, 16'd0};
    tod.epoch = 4'd1;
  end

  // Configuration fields, driven by the tests
  logic cfg_enable;
  logic cfg_ring_reset;
  logic [63:0] cfg_ring_base;
  logic [4:0] cfg_ring_log2;
  logic [15:0] cfg_tail;
  logic cfg_tail_wr;
  logic [15:0] cfg_flush_time;
  logic [31:0] cfg_buf_timeout;
  logic [7:0] cfg_irq_count;
  logic [31:0] cfg_irq_time;
  dma_cfg_t cfg;

  always_comb begin
    cfg.enable = cfg_enable;
    cfg.ring_reset = cfg_ring_reset;
    cfg.ring_base = cfg_ring_base;
    cfg.ring_log2 = cfg_ring_log2;
    cfg.tail = cfg_tail;
    cfg.tail_wr = cfg_tail_wr;
    cfg.flush_time = cfg_flush_time;
    cfg.buf_timeout = cfg_buf_timeout;
    cfg.irq_count = cfg_irq_count;
    cfg.irq_time = cfg_irq_time;
  end

  // Record inputs
  logic [N_FEEDS-1:0] mrec_valid;
  logic [REC_W-1:0] mrec0;
  logic [REC_W-1:0] mrec1;
  logic [N_FEEDS-1:0][4:0] mrec_level;
  logic [4:0] mrec_level0;
  logic [4:0] mrec_level1;
  logic [N_FEEDS-1:0] hrec_valid;
  logic [N_FEEDS-1:0] hrec_ready;
  logic [REC_W-1:0] hrec0;
  logic [REC_W-1:0] hrec1;

  assign mrec_level0 = mrec_level[0];
  assign mrec_level1 = mrec_level[1];

  // AXI4 master
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  // Status fields
  dma_sts_t sts;
  logic [1:0] sts_state;
  logic [7:0] sts_err_code;
  logic [63:0] sts_err_addr;
  logic [15:0] sts_head;
  logic [31:0] sts_cnt_records;
  logic [31:0] sts_cnt_loss_records;
  logic [31:0] sts_cnt_drop0;
  logic [31:0] sts_cnt_drop1;
  logic [31:0] sts_cnt_lost0;
  logic [31:0] sts_cnt_lost1;
  logic [31:0] sts_cnt_lost2;
  logic [31:0] sts_cnt_lost3;
  logic [31:0] sts_cnt_bursts;
  logic [31:0] sts_cnt_bad_desc;
  logic [31:0] sts_cnt_completions;
  logic [31:0] sts_cnt_bresp_err;
  logic [31:0] sts_cnt_rresp_err;
  logic sts_evt_done;
  logic sts_evt_err;
  logic sts_evt_drop;

  assign sts_state = sts.state;
  assign sts_err_code = sts.err_code;
  assign sts_err_addr = sts.err_addr;
  assign sts_head = sts.head;
  assign sts_cnt_records = sts.cnt_records;
  assign sts_cnt_loss_records = sts.cnt_loss_records;
  assign sts_cnt_drop0 = sts.cnt_drop[0];
  assign sts_cnt_drop1 = sts.cnt_drop[1];
  assign sts_cnt_lost0 = sts.cnt_lost[0];
  assign sts_cnt_lost1 = sts.cnt_lost[1];
  assign sts_cnt_lost2 = sts.cnt_lost[2];
  assign sts_cnt_lost3 = sts.cnt_lost[3];
  assign sts_cnt_bursts = sts.cnt_bursts;
  assign sts_cnt_bad_desc = sts.cnt_bad_desc;
  assign sts_cnt_completions = sts.cnt_completions;
  assign sts_cnt_bresp_err = sts.cnt_bresp_err;
  assign sts_cnt_rresp_err = sts.cnt_rresp_err;
  assign sts_evt_done = sts.evt_done;
  assign sts_evt_err = sts.evt_err;
  assign sts_evt_drop = sts.evt_drop;

  lh_rec_dma u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tod        (tod),
      .i_cfg        (cfg),
      .i_mrec_valid (mrec_valid),
      .i_mrec       ({mrec1, mrec0}),
      .o_mrec_level (mrec_level),
      .i_hrec_valid (hrec_valid),
      .o_hrec_ready (hrec_ready),
      .i_hrec       ({hrec1, hrec0}),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_awid   (axi_awid),
      .o_axi_awaddr (axi_awaddr),
      .o_axi_awlen  (axi_awlen),
      .o_axi_awsize (axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awlock (axi_awlock),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot (axi_awprot),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (axi_wready),
      .o_axi_wdata  (axi_wdata),
      .o_axi_wstrb  (axi_wstrb),
      .o_axi_wlast  (axi_wlast),
      .i_axi_bvalid (axi_bvalid),
      .o_axi_bready (axi_bready),
      .i_axi_bid    (axi_bid),
      .i_axi_bresp  (axi_bresp),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .o_axi_arid   (axi_arid),
      .o_axi_araddr (axi_araddr),
      .o_axi_arlen  (axi_arlen),
      .o_axi_arsize (axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arlock (axi_arlock),
      .o_axi_arcache(axi_arcache),
      .o_axi_arprot (axi_arprot),
      .i_axi_rvalid (axi_rvalid),
      .o_axi_rready (axi_rready),
      .i_axi_rid    (axi_rid),
      .i_axi_rdata  (axi_rdata),
      .i_axi_rresp  (axi_rresp),
      .i_axi_rlast  (axi_rlast),
      .o_sts        (sts)
  );

endmodule
