// Register block.
// The AXI4-Lite front end hands each accepted write and read to every register group. A group decodes the full
// address, registers its read word (zero when the address is not its own), and the words are ORed into the response.
// Interrupt status bits are set by the units' one-cycle event pulses.
module lh_csr
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_parse_pkg::*;
  import lh_tstx_pkg::*;
  import lh_engine_pkg::*;
  import lh_servo_pkg::*;
  import lh_pps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                    i_csr_awvalid,
    output logic                    o_csr_awready,
    input  logic [  CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [             2:0] i_csr_awprot,
    input  logic                    i_csr_wvalid,
    output logic                    o_csr_wready,
    input  logic [  CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] i_csr_wstrb,
    output logic                    o_csr_bvalid,
    input  logic                    i_csr_bready,
    output logic [             1:0] o_csr_bresp,
    input  logic                    i_csr_arvalid,
    output logic                    o_csr_arready,
    input  logic [  CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [             2:0] i_csr_arprot,
    output logic                    o_csr_rvalid,
    input  logic                    i_csr_rready,
    output logic [  CSR_DATA_W-1:0] o_csr_rdata,
    output logic [             1:0] o_csr_rresp,

    // Units
    input  tod_bus_t                       i_tod,
    output tod_cfg_t                       o_tod_cfg,
    input  tod_sts_t                       i_tod_sts,
    output logic        [            31:0] o_byte_time,
    output tsrx_cfg_t   [     N_PORTS-1:0] o_tsrx_cfg,
    input  tsrx_sts_t   [     N_PORTS-1:0] i_tsrx_sts,
    output stamp_cfg_t  [N_FEED_PORTS-1:0] o_stamp_cfg,
    input  stamp_sts_t  [N_FEED_PORTS-1:0] i_stamp_sts,
    output match_cfg_t  [     N_FEEDS-1:0] o_match_cfg,
    input  match_sts_t  [     N_FEEDS-1:0] i_match_sts,
    output hist_cfg_t   [     N_FEEDS-1:0] o_hist_cfg,
    input  hist_sts_t   [     N_FEEDS-1:0] i_hist_sts,
    output dma_cfg_t                       o_dma_cfg,
    input  dma_sts_t                       i_dma_sts,
    output parse_cfg_t                     o_parse_cfg,
    input  parse_sts_t                     i_parse_sts,
    output tstx_cfg_t                      o_tstx_cfg,
    input  tstx_sts_t                      i_tstx_sts,
    output engine_cfg_t                    o_engine_cfg,
    input  engine_sts_t                    i_engine_sts,
    output servo_cfg_t                     o_servo_cfg,
    input  servo_sts_t                     i_servo_sts,
    output pps_cfg_t                       o_pps_cfg,
    input  pps_sts_t                       i_pps_sts,
    output pdelay_cfg_t                    o_pdelay_cfg,
    input  pdelay_sts_t                    i_pdelay_sts,

    output logic o_irq
);

  csr_wr_t   wr;
  csr_rd_t   rd;
  csr_word_t rd_data;
  csr_word_t global_rd_data;
  csr_word_t tod_rd_data;
  csr_word_t port_rd_data;
  csr_word_t feed_rd_data;
  csr_word_t dma_rd_data;
  csr_word_t parse_rd_data;
  csr_word_t tstx_rd_data;
  csr_word_t engine_rd_data;
  csr_word_t servo_rd_data;
  csr_word_t pps_rd_data;
  csr_word_t pdelay_rd_data;

  // Bus front end
  lh_csr_axil u_axil (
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
      .o_wr         (wr),
      .o_rd         (rd),
      .i_rd_data    (rd_data)
  );

  // Interrupt sources
  logic [N_IRQ-1:0] irq_events;
  logic [N_FEED_PORTS-1:0] line_sel;

  always_comb begin
    irq_events = '0;
    irq_events[IRQ_DMA_DONE] = i_dma_sts.evt_done;
    irq_events[IRQ_DMA_ERR] = i_dma_sts.evt_err;
    irq_events[IRQ_DMA_DROP] = i_dma_sts.evt_drop;
    irq_events[IRQ_TOD_REFUSED] = i_tod_sts.evt_refused;
    irq_events[IRQ_TOD_SNAP] = i_tod_sts.evt_snap;
    irq_events[IRQ_PARSE_DROP] = i_parse_sts.evt_drop;
    irq_events[IRQ_PTP_DISCARD] = i_engine_sts.evt_discard;
    irq_events[IRQ_DREQ_LOST] = i_engine_sts.evt_dreq_lost || i_tstx_sts.evt_abandon;
    irq_events[IRQ_SERVO_HOLDOVER] = i_servo_sts.evt_holdover;
    irq_events[IRQ_SERVO_STEP] = i_servo_sts.evt_step;
    irq_events[IRQ_SERVO_LOCK] = i_servo_sts.evt_lock;
    irq_events[IRQ_PPS_EVENT] = i_pps_sts.evt_event;
    irq_events[IRQ_PPS_OVERFLOW] = i_pps_sts.evt_overflow;
    irq_events[IRQ_PDELAY_DISCARD] = i_pdelay_sts.evt_discard;
    irq_events[IRQ_PDELAY_SAMPLE] = i_pdelay_sts.evt_sample;
    for (int feed = 0; feed < N_FEEDS; feed++) begin
      irq_events[IRQ_HIST_DONE] |= i_hist_sts[feed].evt_done;
    end
    for (int port = 0; port < N_PORTS; port++) begin
      irq_events[IRQ_SOF_ERR] |= i_tsrx_sts[port].evt_err;
    end
    for (int lane = 0; lane < N_FEED_PORTS; lane++) begin
      irq_events[IRQ_STAMP_FLAG] |= i_stamp_sts[lane].evt_flag;
    end
  end

  // Register groups
  lh_csr_global u_global (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr        (wr),
      .i_rd        (rd),
      .o_rd_data   (global_rd_data),
      .i_irq_events(irq_events),
      .o_irq       (o_irq),
      .o_byte_time (o_byte_time),
      .o_line_sel  (line_sel)
  );

  lh_csr_tod u_tod (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr),
      .i_rd     (rd),
      .o_rd_data(tod_rd_data),
      .i_tod    (i_tod),
      .i_tod_sts(i_tod_sts),
      .o_tod_cfg(o_tod_cfg)
  );

  lh_csr_port u_port (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr       (wr),
      .i_rd       (rd),
      .o_rd_data  (port_rd_data),
      .o_tsrx_cfg (o_tsrx_cfg),
      .i_tsrx_sts (i_tsrx_sts),
      .i_stamp_sts(i_stamp_sts)
  );

  lh_csr_feed u_feed (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr       (wr),
      .i_rd       (rd),
      .o_rd_data  (feed_rd_data),
      .o_match_cfg(o_match_cfg),
      .i_match_sts(i_match_sts),
      .o_hist_cfg (o_hist_cfg),
      .i_hist_sts (i_hist_sts)
  );

  lh_csr_dma u_dma (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr),
      .i_rd     (rd),
      .o_rd_data(dma_rd_data),
      .o_dma_cfg(o_dma_cfg),
      .i_dma_sts(i_dma_sts)
  );

  lh_csr_parse u_parse (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr),
      .i_rd     (rd),
      .o_rd_data(parse_rd_data),
      .o_cfg    (o_parse_cfg),
      .i_sts    (i_parse_sts)
  );

  lh_csr_tstx u_tstx (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr),
      .i_rd     (rd),
      .o_rd_data(tstx_rd_data),
      .o_cfg    (o_tstx_cfg),
      .i_sts    (i_tstx_sts)
  );

  lh_csr_engine u_engine (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr),
      .i_rd     (rd),
      .o_rd_data(engine_rd_data),
      .o_cfg    (o_engine_cfg),
      .i_sts    (i_engine_sts)
  );

  lh_csr_servo u_servo (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr),
      .i_rd     (rd),
      .o_rd_data(servo_rd_data),
      .o_cfg    (o_servo_cfg),
      .i_sts    (i_servo_sts)
  );

  lh_csr_pps u_pps (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr),
      .i_rd     (rd),
      .o_rd_data(pps_rd_data),
      .o_cfg    (o_pps_cfg),
      .i_sts    (i_pps_sts)
  );

  logic [TX_PD_CNT_WORDS-1:0][CNT_W-1:0] tx_pd_cnt;

  assign tx_pd_cnt = {
    i_tstx_sts.cnt_pd_abandoned,
    i_tstx_sts.cnt_pd_fup_frames,
    i_tstx_sts.cnt_pd_resp_frames,
    i_tstx_sts.cnt_pd_req_frames
  };

  lh_csr_pdelay u_pdelay (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_wr                 (wr),
      .i_rd                 (rd),
      .o_rd_data            (pdelay_rd_data),
      .o_cfg                (o_pdelay_cfg),
      .i_sts                (i_pdelay_sts),
      .i_tx_cnt             (tx_pd_cnt),
      .i_tx_next_seq        (i_tstx_sts.next_pd_seq),
      .i_servo_cnt_link     (i_servo_sts.cnt_link),
      .i_servo_cnt_link_drop(i_servo_sts.cnt_link_drop)
  );

  // Every group returns zero outside its own addresses
  assign rd_data = global_rd_data | tod_rd_data | port_rd_data | feed_rd_data | dma_rd_data | parse_rd_data |
      tstx_rd_data | engine_rd_data | servo_rd_data | pps_rd_data | pdelay_rd_data;

  always_comb begin
    for (int lane = 0; lane < N_FEED_PORTS; lane++) begin
      o_stamp_cfg[lane].line = line_e'(line_sel[lane]);
    end
  end

endmodule
