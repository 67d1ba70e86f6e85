// Testbench harness that runs the proof properties as concurrent assertions on the proved units
`timescale 1ns / 1ps
module tb_lh_formal_sva;

  import lh_pkg::*;
  import lh_rec_dma_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int FIFO_WIDTH = 8;
  localparam int FIFO_SMALL_DEPTH = 5;
  localparam int FIFO_LARGE_DEPTH = 16;
  localparam int ARB_N = 4;
  localparam int RAM_FLOP_WIDTH = 40;
  localparam int RAM_FLOP_DEPTH = 64;
  localparam int RAM_TILE_WIDTH = 111;
  localparam int RAM_TILE_DEPTH = 64;
  localparam int RAM_ADDR_W = 6;
  localparam int MSG_W = $bits(smsg_t);

  logic i_clk;
  logic i_rst_n;
  longint unsigned cycle;

  initial begin
    i_clk = 1'b0;
    cycle = 0;
  end
  always #1.5 i_clk = ~i_clk;

  // Cycle watchdog
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "WATCHDOG: %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // FIFOs
  logic [1:0] fifo_in_valid;
  logic [1:0] fifo_in_ready;
  logic [1:0][FIFO_WIDTH-1:0] fifo_in_data;
  logic [1:0] fifo_out_valid;
  logic [1:0] fifo_out_ready;
  logic [1:0][FIFO_WIDTH-1:0] fifo_out_data;
  logic [$clog2(FIFO_SMALL_DEPTH+1)-1:0] fifo_small_count;
  logic [$clog2(FIFO_LARGE_DEPTH+1)-1:0] fifo_large_count;

  lh_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_SMALL_DEPTH)
  ) u_fifo_small (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_in_valid[0]),
      .o_ready(fifo_in_ready[0]),
      .i_data (fifo_in_data[0]),
      .o_valid(fifo_out_valid[0]),
      .i_ready(fifo_out_ready[0]),
      .o_data (fifo_out_data[0]),
      .o_count(fifo_small_count)
  );

  lh_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_LARGE_DEPTH)
  ) u_fifo_large (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_in_valid[1]),
      .o_ready(fifo_in_ready[1]),
      .i_data (fifo_in_data[1]),
      .o_valid(fifo_out_valid[1]),
      .i_ready(fifo_out_ready[1]),
      .o_data (fifo_out_data[1]),
      .o_count(fifo_large_count)
  );

  // Arbiter
  logic [ARB_N-1:0] arb_req;
  logic [ARB_N-1:0] arb_gnt;
  logic [$clog2(ARB_N)-1:0] arb_gnt_idx;
  logic arb_accept;

  lh_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (arb_req),
      .o_gnt    (arb_gnt),
      .o_gnt_idx(arb_gnt_idx),
      .i_accept (arb_accept)
  );

  // RAMs, one of flops and one of macros
  logic [1:0] ram_wr_en;
  logic [1:0][RAM_ADDR_W-1:0] ram_wr_addr;
  logic [RAM_TILE_WIDTH-1:0] ram_wr_data;
  logic [1:0] ram_rd_en;
  logic [1:0][RAM_ADDR_W-1:0] ram_rd_addr;
  logic [RAM_FLOP_WIDTH-1:0] ram_flop_rd_data;
  logic [RAM_TILE_WIDTH-1:0] ram_tile_rd_data;

  lh_ram_1r1w #(
      .WIDTH(RAM_FLOP_WIDTH),
      .DEPTH(RAM_FLOP_DEPTH)
  ) u_ram_flops (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en[0]),
      .i_wr_addr(ram_wr_addr[0]),
      .i_wr_data(ram_wr_data[RAM_FLOP_WIDTH-1:0]),
      .i_rd_en  (ram_rd_en[0]),
      .i_rd_addr(ram_rd_addr[0]),
      .o_rd_data(ram_flop_rd_data)
  );

  lh_ram_1r1w #(
      .WIDTH(RAM_TILE_WIDTH),
      .DEPTH(RAM_TILE_DEPTH)
  ) u_ram_tiles (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en[1]),
      .i_wr_addr(ram_wr_addr[1]),
      .i_wr_data(ram_wr_data),
      .i_rd_en  (ram_rd_en[1]),
      .i_rd_addr(ram_rd_addr[1]),
      .o_rd_data(ram_tile_rd_data)
  );

  // Record intake
  logic running;
  logic [N_FEEDS-1:0] mrec_valid;
  logic [N_FEEDS-1:0][REC_W-1:0] mrec;
  logic [N_FEEDS-1:0][4:0] mrec_level;
  logic [N_FEEDS-1:0] hrec_valid;
  logic [N_FEEDS-1:0] hrec_ready;
  logic [N_FEEDS-1:0][REC_W-1:0] hrec;
  logic [MAIN_COUNT_W-1:0] q_count;
  logic q_push;
  logic [QENT_W-1:0] q_data;
  logic [N_FEEDS-1:0] rec_lost;
  logic [N_FEEDS-1:0] rec_drop;
  logic [N_FEEDS-1:0] loss_made;
  logic intake_empty;
  qent_t q_data_s;

  lh_rec_dma_intake u_intake (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      ('0),
      .i_epoch     ('0),
      .i_running   (running),
      .i_mrec_valid(mrec_valid),
      .i_mrec      (mrec),
      .o_mrec_level(mrec_level),
      .i_hrec_valid(hrec_valid),
      .o_hrec_ready(hrec_ready),
      .i_hrec      (hrec),
      .i_q_count   (q_count),
      .o_q_push    (q_push),
      .o_q_data    (q_data_s),
      .o_lost      (rec_lost),
      .o_drop      (rec_drop),
      .o_loss_made (loss_made),
      .o_empty     (intake_empty)
  );

  assign q_data = q_data_s;

  // Lane router
  logic [N_FEED_PORTS-1:0] lane_valid;
  logic [N_FEED_PORTS-1:0] lane_ready;
  logic [N_FEED_PORTS-1:0][MSG_W-1:0] lane_msg;
  logic [N_FEEDS-1:0] route_valid;
  logic [N_FEEDS-1:0] route_ready;
  logic [N_FEEDS-1:0][MSG_W-1:0] route_msg;
  smsg_t [N_FEED_PORTS-1:0] lane_msg_s;
  smsg_t [N_FEEDS-1:0] route_msg_s;

  always_comb begin
    for (int lane = 0; lane < N_FEED_PORTS; lane++) begin
      lane_msg_s[lane] = smsg_t'(lane_msg[lane]);
    end
    for (int feed = 0; feed < N_FEEDS; feed++) begin
      route_msg[feed] = route_msg_s[feed];
    end
  end

  lh_lane_route u_route (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_msg_valid(lane_valid),
      .o_msg_ready(lane_ready),
      .i_msg      (lane_msg_s),
      .o_msg_valid(route_valid),
      .i_msg_ready(route_ready),
      .o_msg      (route_msg_s)
  );

  // Matcher
  logic [$bits(tod_bus_t)-1:0] tod;
  logic [$bits(elapsed_t)-1:0] elapsed;
  logic flush;
  logic resync;
  logic scrub_en;
  logic [31:0] age_out_ns;
  logic match_valid;
  logic match_ready;
  logic [MSG_W-1:0] match_msg;
  logic match_rec_valid;
  logic [REC_W-1:0] match_rec;
  logic [4:0] match_rec_level;
  logic match_smp_valid;
  match_cfg_t match_cfg;
  hist_smp_t match_smp;
  match_sts_t match_sts;

  always_comb begin
    match_cfg.flush      = flush;
    match_cfg.resync     = resync;
    match_cfg.scrub_en   = scrub_en;
    match_cfg.age_out_ns = age_out_ns;
  end

  lh_ab_match #(
      .FEED(0)
  ) u_match (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tod      (tod_bus_t'(tod)),
      .i_elapsed  (elapsed_t'(elapsed)),
      .i_cfg      (match_cfg),
      .i_msg_valid(match_valid),
      .o_msg_ready(match_ready),
      .i_msg      (smsg_t'(match_msg)),
      .o_rec_valid(match_rec_valid),
      .o_rec      (match_rec),
      .i_rec_level(match_rec_level),
      .o_smp_valid(match_smp_valid),
      .o_smp      (match_smp),
      .o_sts      (match_sts)
  );

  // Delay_Req scheduler
  logic dreq_clear;
  logic [7:0] dreq_every;
  logic [31:0] dreq_timeout;
  logic [31:0] dreq_seed;
  logic [PORT_ID_W-1:0] dreq_own_port;
  logic sync_accept;
  logic [31:0] sync_mask;
  logic [PTP_SEQ_W-1:0] last_sync_seq;
  logic resp_accept;
  logic dreq_req;
  logic dreq_busy;
  logic dreq_sent_valid;
  logic [PTP_SEQ_W-1:0] dreq_sent_seq;
  logic dreq_done_valid;
  logic [$bits(dreq_done_t)-1:0] dreq_done;
  logic [1:0] dreq_state;
  lh_engine_pkg::dreq_state_e dreq_state_s;

  lh_ptp_engine_dreq u_dreq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (dreq_clear),
      .i_every          (dreq_every),
      .i_timeout        (dreq_timeout),
      .i_seed           (dreq_seed),
      .i_own_port       (dreq_own_port),
      .i_sync_accept    (sync_accept),
      .i_sync_mask      (sync_mask),
      .i_last_sync_seq  (last_sync_seq),
      .i_resp_accept    (resp_accept),
      .o_dreq_req       (dreq_req),
      .i_dreq_busy      (dreq_busy),
      .i_dreq_sent_valid(dreq_sent_valid),
      .i_dreq_sent_seq  (dreq_sent_seq),
      .i_dreq_done_valid(dreq_done_valid),
      .i_dreq_done      (dreq_done_t'(dreq_done)),
      .o_state          (dreq_state_s),
      .o_seq            (),
      .o_t3             (),
      .o_t3_epoch       (),
      .o_trigger        (),
      .o_resp_port      (),
      .o_due            (),
      .o_armed          (),
      .o_cnt_dreq       (),
      .o_cnt_lost       (),
      .o_cnt_abandoned  ()
  );

  assign dreq_state = dreq_state_s;

  // Peer delay requester, at the proof's timer size
  localparam int PDREQ_TIMER_W = 4;

  logic pdreq_clear;
  logic signed [7:0] pdreq_log_interval;
  logic [31:0] pdreq_timeout;
  logic [PORT_ID_W-1:0] pdreq_own_port;
  logic pdreq_msg_valid;
  logic [$bits(ptp_msg_t)-1:0] pdreq_msg;
  logic pdreq_valid;
  logic pdreq_ready;
  logic pdreq_sent_valid;
  logic [PTP_SEQ_W-1:0] pdreq_sent_seq;
  logic pdreq_done_valid;
  logic [$bits(tx_done_t)-1:0] pdreq_done;
  logic pdreq_link_valid;
  logic pdreq_outstanding;

  lh_ptp_pdelay_req #(
      .TIMER_W(PDREQ_TIMER_W)
  ) u_pdreq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (pdreq_clear),
      .i_log_interval(pdreq_log_interval),
      .i_timeout     (pdreq_timeout),
      .i_domain      (8'd0),
      .i_own_port    (pdreq_own_port),
      .i_msg_valid   (pdreq_msg_valid),
      .i_msg         (ptp_msg_t'(pdreq_msg)),
      .o_preq_valid  (pdreq_valid),
      .i_preq_ready  (pdreq_ready),
      .i_sent_valid  (pdreq_sent_valid),
      .i_sent_kind   (TX_PDELAY_REQ),
      .i_sent_seq    (pdreq_sent_seq),
      .i_done_valid  (pdreq_done_valid),
      .i_done        (tx_done_t'(pdreq_done)),
      .o_link_valid  (pdreq_link_valid),
      .o_link        (),
      .o_last        (),
      .o_outstanding (pdreq_outstanding),
      .o_sample_seen (),
      .o_cnt         ()
  );

  // Time-of-day counter
  logic [39:0] tod_addend;
  logic tod_addend_wr;
  logic tod_step_wr;
  logic [47:0] tod_step_sec;
  logic [31:0] tod_step_ns;
  logic tod_set_wr;
  logic [47:0] tod_set_sec;
  logic [31:0] tod_set_ns;
  logic tod_slew_wr;
  logic [63:0] tod_slew_amt;
  logic [31:0] tod_slew_rate;
  logic tod_utc_wr;
  logic [15:0] tod_utc_pending;
  logic [47:0] tod_utc_apply_sec;
  logic snap_req;
  tod_cfg_t tod_cfg;
  servo_cmd_t tod_servo;
  tod_bus_t tod_bus;
  elapsed_t tod_elapsed;
  tod_sts_t tod_sts;

  always_comb begin
    tod_cfg               = '0;
    tod_cfg.addend        = tod_addend;
    tod_cfg.addend_wr     = tod_addend_wr;
    tod_cfg.step_sec      = tod_step_sec;
    tod_cfg.step_ns       = tod_step_ns;
    tod_cfg.step_wr       = tod_step_wr;
    tod_cfg.set_time.sec  = tod_set_sec;
    tod_cfg.set_time.ns   = tod_set_ns;
    tod_cfg.set_wr        = tod_set_wr;
    tod_cfg.slew_amt      = tod_slew_amt;
    tod_cfg.slew_wr       = tod_slew_wr;
    tod_cfg.slew_rate     = tod_slew_rate;
    tod_cfg.utc_pending   = tod_utc_pending;
    tod_cfg.utc_apply_sec = tod_utc_apply_sec;
    tod_cfg.utc_wr        = tod_utc_wr;
    tod_cfg.snap_req      = snap_req;
    tod_servo             = '0;
  end

  lh_tod u_tod (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (tod_cfg),
      .i_servo  (tod_servo),
      .o_tod    (tod_bus),
      .o_elapsed(tod_elapsed),
      .o_sts    (tod_sts)
  );

  // Message stamper
  logic [31:0] byte_time;
  logic stamp_line;
  logic evt_valid;
  logic evt_ready;
  logic [$bits(evt_t)-1:0] evt;
  logic sof_rd_en;
  logic [SOF_IDX_W-1:0] sof_rd_idx;
  logic [$bits(sof_entry_t)-1:0] sof_rd_data;
  logic sof_rd_valid;
  logic stamp_valid;
  stamp_t stamp;
  logic stamp_msg_valid;
  logic stamp_msg_ready;
  smsg_t stamp_msg;
  stamp_sts_t stamp_sts;
  stamp_cfg_t stamp_cfg;

  assign stamp_cfg.line = line_e'(stamp_line);

  lh_msg_stamp u_stamp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tod         (tod_bus_t'(tod)),
      .i_byte_time   (byte_time),
      .i_cfg         (stamp_cfg),
      .i_evt_valid   (evt_valid),
      .o_evt_ready   (evt_ready),
      .i_evt         (evt_t'(evt)),
      .o_sof_rd_en   (sof_rd_en),
      .o_sof_rd_idx  (sof_rd_idx),
      .i_sof_rd_data (sof_entry_t'(sof_rd_data)),
      .i_sof_rd_valid(sof_rd_valid),
      .o_stamp_valid (stamp_valid),
      .o_stamp       (stamp),
      .o_msg_valid   (stamp_msg_valid),
      .i_msg_ready   (stamp_msg_ready),
      .o_msg         (stamp_msg),
      .o_sts         (stamp_sts)
  );

  // Histograms
  logic hist_enable;
  logic hist_snap_req;
  logic [31:0] hist_lat_base;
  logic [4:0] hist_lat_shift;
  logic [31:0] hist_skew_base;
  logic [4:0] hist_skew_shift;
  logic hist_smp_valid;
  logic hist_lat_valid;
  logic [31:0] hist_latency;
  logic hist_skew_valid;
  logic [31:0] hist_skew;
  logic hist_rec_valid;
  logic hist_rec_ready;
  rec_t hist_rec;
  hist_cfg_t hist_cfg;
  hist_smp_t hist_smp;
  hist_sts_t hist_sts;

  always_comb begin
    hist_cfg             = '0;
    hist_cfg.enable      = hist_enable;
    hist_cfg.snap_req    = hist_snap_req;
    hist_cfg.lat_base    = hist_lat_base;
    hist_cfg.lat_shift   = hist_lat_shift;
    hist_cfg.skew_base   = hist_skew_base;
    hist_cfg.skew_shift  = hist_skew_shift;
    hist_smp.lat_valid   = hist_lat_valid;
    hist_smp.latency     = hist_latency;
    hist_smp.skew_valid  = hist_skew_valid;
    hist_smp.skew        = hist_skew;
  end

  lh_hist u_hist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tod      (tod_bus_t'(tod)),
      .i_cfg      (hist_cfg),
      .i_smp_valid(hist_smp_valid),
      .i_smp      (hist_smp),
      .o_rec_valid(hist_rec_valid),
      .i_rec_ready(hist_rec_ready),
      .o_rec      (hist_rec),
      .o_sts      (hist_sts)
  );

  // FIFO with the late-push write style
  logic fifo_late_in_valid;
  logic fifo_late_in_ready;
  logic [FIFO_WIDTH-1:0] fifo_late_in_data;
  logic fifo_late_out_valid;
  logic fifo_late_out_ready;
  logic [FIFO_WIDTH-1:0] fifo_late_out_data;
  logic [$clog2(FIFO_SMALL_DEPTH+1)-1:0] fifo_late_count;

  lh_fifo #(
      .WIDTH    (FIFO_WIDTH),
      .DEPTH    (FIFO_SMALL_DEPTH),
      .LATE_PUSH(1'b1)
  ) u_fifo_late (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_late_in_valid),
      .o_ready(fifo_late_in_ready),
      .i_data (fifo_late_in_data),
      .o_valid(fifo_late_out_valid),
      .i_ready(fifo_late_out_ready),
      .o_data (fifo_late_out_data),
      .o_count(fifo_late_count)
  );

  // Record burst writer behind a record FIFO
  logic bw_running;
  logic bw_resetting;
  logic bw_head_valid;
  logic [AXI_ADDR_W-1:0] bw_head_addr;
  logic [31:0] bw_head_length;
  logic bw_head_bad;
  logic bw_head_pop;
  logic bw_table_room;
  logic [SLOT_W-1:0] bw_alloc_slot;
  logic bw_wb_valid;
  logic bw_wb_issue;
  logic bw_b_data;
  logic bw_b_wb;
  logic bw_trk_valid;
  logic bw_trk_wb;
  trk_t bw_trk;
  logic bw_push;
  logic bw_push_ready;
  logic [QENT_W-1:0] bw_push_data;
  logic bw_q_valid;
  logic bw_q_pop;
  logic [QENT_W-1:0] bw_q_data;
  logic bw_discard;
  logic bw_awvalid;
  logic bw_awready;
  logic [7:0] bw_awlen;
  logic bw_wvalid;
  logic bw_wready;
  logic bw_wlast;
  logic [5:0] bw_data_out;
  logic [2:0] bw_wb_out;

  lh_fifo #(
      .WIDTH(QENT_W),
      .DEPTH(MAIN_DEPTH)
  ) u_bw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(bw_push),
      .o_ready(bw_push_ready),
      .i_data (bw_push_data),
      .o_valid(bw_q_valid),
      .i_ready(bw_q_pop),
      .o_data (bw_q_data),
      .o_count()
  );

  lh_rec_dma_burst u_burst (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_running       (bw_running),
      .i_resetting     (bw_resetting),
      .i_flush_time    (16'd12),
      .i_buf_timeout   (32'd300),
      .i_head_valid    (bw_head_valid),
      .i_head_addr     (bw_head_addr),
      .i_head_length   (bw_head_length),
      .i_head_irq      (1'b0),
      .i_head_bad      (bw_head_bad),
      .o_head_pop      (bw_head_pop),
      .i_table_room    (bw_table_room),
      .i_alloc_slot    (bw_alloc_slot),
      .o_alloc_valid   (),
      .o_alloc_bad     (),
      .o_alloc_irq     (),
      .o_alloc_addr    (),
      .o_issue_valid   (),
      .o_issue_slot    (),
      .o_close_valid   (),
      .o_close_slot    (),
      .o_close_timeout (),
      .o_close_reset   (),
      .o_close_error   (),
      .i_wb_valid      (bw_wb_valid),
      .i_wb_addr       (64'h1000),
      .i_wb_count      (32'd5),
      .i_wb_status     (32'd1),
      .o_wb_issue      (bw_wb_issue),
      .i_b_data        (bw_b_data),
      .i_b_wb          (bw_b_wb),
      .o_trk_valid     (bw_trk_valid),
      .o_trk           (bw_trk),
      .i_q_push        (bw_push && bw_push_ready),
      .i_q_valid       (bw_q_valid),
      .i_q_data        (bw_q_data),
      .o_q_pop         (bw_q_pop),
      .o_discard       (bw_discard),
      .o_discard_src   (),
      .o_discard_weight(),
      .o_axi_awvalid   (bw_awvalid),
      .i_axi_awready   (bw_awready),
      .o_axi_awaddr    (),
      .o_axi_awlen     (bw_awlen),
      .o_axi_wvalid    (bw_wvalid),
      .i_axi_wready    (bw_wready),
      .o_axi_wdata     (),
      .o_axi_wstrb     (),
      .o_axi_wlast     (bw_wlast),
      .o_idle          (),
      .o_data_out      (bw_data_out),
      .o_wb_out        (bw_wb_out),
      .o_burst         ()
  );

  assign bw_trk_wb = bw_trk.wb;

  // Descriptor fetch
  logic df_running;
  logic df_clear;
  logic [15:0] df_ring_mask;
  logic [15:0] df_tail;
  logic df_tail_wr;
  logic df_arvalid;
  logic df_arready;
  logic df_rvalid;
  logic [1:0] df_rresp;
  logic df_head_valid;
  logic df_head_pop;
  logic df_idle;

  lh_rec_dma_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_running    (df_running),
      .i_clear      (df_clear),
      .i_ring_base  (64'h4000_0000),
      .i_ring_hi_inc('0),
      .i_ring_mask  (df_ring_mask),
      .i_tail       (df_tail),
      .i_tail_wr    (df_tail_wr),
      .o_axi_arvalid(df_arvalid),
      .i_axi_arready(df_arready),
      .o_axi_araddr (),
      .i_axi_rvalid (df_rvalid),
      .o_axi_rready (),
      .i_axi_rdata  ('0),
      .i_axi_rresp  (df_rresp),
      .i_axi_rlast  (1'b1),
      .o_head_valid (df_head_valid),
      .o_head_addr  (),
      .o_head_length(),
      .o_head_irq   (),
      .o_head_bad   (),
      .i_head_pop   (df_head_pop),
      .o_rerr       (),
      .o_rerr_addr  (),
      .o_rerr_resp  (),
      .o_idle       (df_idle)
  );

  // Completion unit behind a second burst writer, with a ring that crosses a carry of its base
  localparam logic [AXI_ADDR_W-1:0] CP_RING_BASE = 64'h0000_0001_FFFF_FF00;
  localparam logic [RING_HI_W-1:0] CP_RING_HI_INC = CP_RING_BASE[AXI_ADDR_W-1:RING_LOW_W] + 1'b1;

  logic cp_running;
  logic cp_resetting;
  logic cp_clear;
  logic [15:0] cp_ring_mask;
  logic cp_head_valid;
  logic [AXI_ADDR_W-1:0] cp_head_addr;
  logic [31:0] cp_head_length;
  logic cp_head_bad;
  logic cp_push;
  logic cp_push_ready;
  logic [QENT_W-1:0] cp_push_data;
  logic cp_q_valid;
  logic cp_q_pop;
  logic [QENT_W-1:0] cp_q_data;
  logic cp_awready;
  logic cp_wready;
  logic cp_bvalid;
  logic cp_bready;
  logic [1:0] cp_bresp;
  logic cp_burst_idle;
  logic cp_idle;
  logic cp_table_room;
  logic [SLOT_W-1:0] cp_alloc_slot;
  logic cp_alloc_valid;
  logic cp_alloc_bad;
  logic cp_alloc_irq;
  logic [AXI_ADDR_W-1:0] cp_alloc_addr;
  logic cp_issue_valid;
  logic [SLOT_W-1:0] cp_issue_slot;
  logic cp_close_valid;
  logic [SLOT_W-1:0] cp_close_slot;
  logic cp_close_timeout;
  logic cp_close_reset;
  logic cp_close_error;
  logic cp_wb_valid;
  logic [AXI_ADDR_W-1:0] cp_wb_addr;
  logic [31:0] cp_wb_count;
  logic [31:0] cp_wb_status;
  logic cp_wb_issue;
  logic cp_b_data;
  logic cp_b_wb;
  logic cp_trk_valid;
  trk_t cp_trk;

  lh_fifo #(
      .WIDTH(QENT_W),
      .DEPTH(MAIN_DEPTH)
  ) u_cp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cp_push),
      .o_ready(cp_push_ready),
      .i_data (cp_push_data),
      .o_valid(cp_q_valid),
      .i_ready(cp_q_pop),
      .o_data (cp_q_data),
      .o_count()
  );

  lh_rec_dma_burst u_cp_burst (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_running       (cp_running),
      .i_resetting     (cp_resetting),
      .i_flush_time    (16'd10),
      .i_buf_timeout   (32'd200),
      .i_head_valid    (cp_head_valid),
      .i_head_addr     (cp_head_addr),
      .i_head_length   (cp_head_length),
      .i_head_irq      (1'b0),
      .i_head_bad      (cp_head_bad),
      .o_head_pop      (),
      .i_table_room    (cp_table_room),
      .i_alloc_slot    (cp_alloc_slot),
      .o_alloc_valid   (cp_alloc_valid),
      .o_alloc_bad     (cp_alloc_bad),
      .o_alloc_irq     (cp_alloc_irq),
      .o_alloc_addr    (cp_alloc_addr),
      .o_issue_valid   (cp_issue_valid),
      .o_issue_slot    (cp_issue_slot),
      .o_close_valid   (cp_close_valid),
      .o_close_slot    (cp_close_slot),
      .o_close_timeout (cp_close_timeout),
      .o_close_reset   (cp_close_reset),
      .o_close_error   (cp_close_error),
      .i_wb_valid      (cp_wb_valid),
      .i_wb_addr       (cp_wb_addr),
      .i_wb_count      (cp_wb_count),
      .i_wb_status     (cp_wb_status),
      .o_wb_issue      (cp_wb_issue),
      .i_b_data        (cp_b_data),
      .i_b_wb          (cp_b_wb),
      .o_trk_valid     (cp_trk_valid),
      .o_trk           (cp_trk),
      .i_q_push        (cp_push && cp_push_ready),
      .i_q_valid       (cp_q_valid),
      .i_q_data        (cp_q_data),
      .o_q_pop         (cp_q_pop),
      .o_discard       (),
      .o_discard_src   (),
      .o_discard_weight(),
      .o_axi_awvalid   (),
      .i_axi_awready   (cp_awready),
      .o_axi_awaddr    (),
      .o_axi_awlen     (),
      .o_axi_wvalid    (),
      .i_axi_wready    (cp_wready),
      .o_axi_wdata     (),
      .o_axi_wstrb     (),
      .o_axi_wlast     (),
      .o_idle          (cp_burst_idle),
      .o_data_out      (),
      .o_wb_out        (),
      .o_burst         ()
  );

  lh_rec_dma_cpl u_cpl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (cp_clear),
      .i_ring_base      (CP_RING_BASE),
      .i_ring_hi_inc    (CP_RING_HI_INC),
      .i_ring_mask      (cp_ring_mask),
      .i_irq_count      (8'd3),
      .i_irq_time       (32'd50),
      .i_alloc_valid    (cp_alloc_valid),
      .i_alloc_bad      (cp_alloc_bad),
      .i_alloc_irq      (cp_alloc_irq),
      .i_alloc_addr     (cp_alloc_addr),
      .o_alloc_slot     (cp_alloc_slot),
      .o_table_room     (cp_table_room),
      .i_issue_valid    (cp_issue_valid),
      .i_issue_slot     (cp_issue_slot),
      .i_close_valid    (cp_close_valid),
      .i_close_slot     (cp_close_slot),
      .i_close_timeout  (cp_close_timeout),
      .i_close_reset    (cp_close_reset),
      .i_close_error    (cp_close_error),
      .o_wb_valid       (cp_wb_valid),
      .o_wb_addr        (cp_wb_addr),
      .o_wb_count       (cp_wb_count),
      .o_wb_status      (cp_wb_status),
      .i_wb_issue       (cp_wb_issue),
      .i_trk_valid      (cp_trk_valid),
      .i_trk            (cp_trk),
      .i_axi_bvalid     (cp_bvalid),
      .o_axi_bready     (cp_bready),
      .i_axi_bresp      (cp_bresp),
      .o_b_data         (cp_b_data),
      .o_b_wb           (cp_b_wb),
      .o_lost_valid     (),
      .o_lost           (),
      .o_berr           (),
      .o_berr_addr      (),
      .o_berr_resp      (),
      .o_berr_wb        (),
      .o_head           (),
      .o_evt_done       (),
      .o_cnt_records    (),
      .o_cnt_completions(),
      .o_cnt_bad_desc   (),
      .o_cnt_bresp_err  (),
      .o_idle           (cp_idle)
  );

  // Record writer top with a random memory and a software ring model
  logic rd_enable;
  logic rd_ring_reset;
  logic [15:0] rd_tail;
  logic rd_tail_wr;
  logic [N_FEEDS-1:0] rd_mrec_valid;
  logic [N_FEEDS-1:0][REC_W-1:0] rd_mrec;
  logic [N_FEEDS-1:0] rd_hrec_valid;
  logic [N_FEEDS-1:0] rd_hrec_ready;
  logic [N_FEEDS-1:0][REC_W-1:0] rd_hrec;
  logic rd_awvalid;
  logic rd_awready;
  logic [7:0] rd_awlen;
  logic rd_wvalid;
  logic rd_wready;
  logic rd_wlast;
  logic rd_bvalid;
  logic rd_bready;
  logic [1:0] rd_bresp;
  logic rd_arvalid;
  logic rd_arready;
  logic [AXI_ADDR_W-1:0] rd_araddr;
  logic rd_rvalid;
  logic rd_rready;
  logic [AXI_DATA_W-1:0] rd_rdata;
  logic [1:0] rd_rresp;
  dma_cfg_t rd_cfg;
  dma_sts_t rd_sts;
  logic [1:0] rd_state;
  logic [15:0] rd_head;

  always_comb begin
    rd_cfg = '0;
    rd_cfg.enable = rd_enable;
    rd_cfg.ring_reset = rd_ring_reset;
    rd_cfg.ring_base = 64'h1000_0000;
    // Eight ring entries, held through resets, because the completion unit's checker takes the size as
    // fixed outside a clear
    rd_cfg.ring_log2 = 5'd3;
    rd_cfg.tail = rd_tail;
    rd_cfg.tail_wr = rd_tail_wr;
    rd_cfg.flush_time = 16'd8;
    rd_cfg.buf_timeout = 32'd200;
    rd_cfg.irq_count = 8'd1;
  end

  assign rd_state = rd_sts.state;
  assign rd_head = rd_sts.head;

  lh_rec_dma u_rec_dma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tod        ('0),
      .i_cfg        (rd_cfg),
      .i_mrec_valid (rd_mrec_valid),
      .i_mrec       (rd_mrec),
      .o_mrec_level (),
      .i_hrec_valid (rd_hrec_valid),
      .o_hrec_ready (rd_hrec_ready),
      .i_hrec       (rd_hrec),
      .o_axi_awvalid(rd_awvalid),
      .i_axi_awready(rd_awready),
      .o_axi_awid   (),
      .o_axi_awaddr (),
      .o_axi_awlen  (rd_awlen),
      .o_axi_awsize (),
      .o_axi_awburst(),
      .o_axi_awlock (),
      .o_axi_awcache(),
      .o_axi_awprot (),
      .o_axi_wvalid (rd_wvalid),
      .i_axi_wready (rd_wready),
      .o_axi_wdata  (),
      .o_axi_wstrb  (),
      .o_axi_wlast  (rd_wlast),
      .i_axi_bvalid (rd_bvalid),
      .o_axi_bready (rd_bready),
      .i_axi_bid    ('0),
      .i_axi_bresp  (rd_bresp),
      .o_axi_arvalid(rd_arvalid),
      .i_axi_arready(rd_arready),
      .o_axi_arid   (),
      .o_axi_araddr (rd_araddr),
      .o_axi_arlen  (),
      .o_axi_arsize (),
      .o_axi_arburst(),
      .o_axi_arlock (),
      .o_axi_arcache(),
      .o_axi_arprot (),
      .i_axi_rvalid (rd_rvalid),
      .o_axi_rready (rd_rready),
      .i_axi_rid    ('0),
      .i_axi_rdata  (rd_rdata),
      .i_axi_rresp  (rd_rresp),
      .i_axi_rlast  (1'b1),
      .o_sts        (rd_sts)
  );

  // PTP parser
  logic [2:0] parse_enables;
  logic parse_tvalid;
  logic [STREAM_W-1:0] parse_tdata;
  logic [KEEP_W-1:0] parse_tkeep;
  logic parse_tlast;
  logic parse_tuser;
  logic parse_msg_valid;
  ptp_msg_t parse_msg;
  lh_parse_pkg::parse_cfg_t parse_cfg;
  lh_parse_pkg::parse_sts_t parse_sts;

  assign parse_cfg = lh_parse_pkg::parse_cfg_t'(parse_enables);

  lh_ptp_parse u_parse (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tod           (tod_bus_t'(tod)),
      .i_cfg           (parse_cfg),
      .i_rx_tvalid     (parse_tvalid),
      .i_rx_tdata      (parse_tdata),
      .i_rx_tkeep      (parse_tkeep),
      .i_rx_tlast      (parse_tlast),
      .i_rx_tuser      (parse_tuser),
      .i_sof_info_valid(1'b0),
      .i_sof_info      ('0),
      .o_msg_valid     (parse_msg_valid),
      .o_msg           (parse_msg),
      .o_sts           (parse_sts)
  );

  // Timing transmitter
  logic [1:0] tstx_transport;
  logic tstx_vlan_en;
  logic [7:0] tstx_domain;
  logic [31:0] tstx_timeout;
  logic tstx_req;
  logic tstx_busy;
  logic tstx_tvalid;
  logic tstx_tready;
  logic tstx_tlast;
  logic tstx_sof_valid;
  logic [LANE_W-1:0] tstx_sof_lane;
  logic tstx_done_valid;
  logic tstx_preq_valid;
  logic tstx_preq_ready;
  logic tstx_resp_valid;
  logic tstx_resp_ready;
  logic [$bits(tx_answer_t)-1:0] tstx_resp;
  logic tstx_fup_valid;
  logic tstx_fup_ready;
  logic [$bits(tx_answer_t)-1:0] tstx_fup;
  logic tstx_pd_done_valid;
  logic tstx_pd_done_ok;
  tx_kind_e tstx_pd_done_kind;
  tx_done_t tstx_pd_done;
  lh_tstx_pkg::tstx_cfg_t tstx_cfg;
  lh_tstx_pkg::tstx_sts_t tstx_sts;

  always_comb begin
    tstx_cfg = '0;
    tstx_cfg.transport = tstx_transport;
    tstx_cfg.vlan_en = tstx_vlan_en;
    tstx_cfg.vlan_vid = 12'd100;
    tstx_cfg.dst_mac = 48'h011B_1900_0000;
    tstx_cfg.src_mac = 48'h0200_0000_0001;
    tstx_cfg.dst_ip4 = 32'hE000_0181;
    tstx_cfg.dst_ip6 = 128'hFF0E_0000_0000_0000_0000_0000_0000_0181;
    tstx_cfg.hop_limit = 8'd1;
    tstx_cfg.udp_src_port = 16'd319;
    tstx_cfg.own_port = 80'h1;
    tstx_cfg.domain = tstx_domain;
    tstx_cfg.tx_latency = 32'h0064_0000;
    tstx_cfg.timeout = tstx_timeout;
  end

  lh_ts_tx u_tstx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tod            (tod_bus_t'(tod)),
      .i_byte_time      (byte_time),
      .i_cfg            (tstx_cfg),
      .i_restart        (1'b0),
      .i_dreq_req       (tstx_req),
      .o_dreq_busy      (tstx_busy),
      .o_dreq_sent_valid(),
      .o_dreq_sent_seq  (),
      .o_dreq_done_valid(tstx_done_valid),
      .o_dreq_done      (),
      .i_pd_log_interval(-8'sd3),
      .i_preq_valid     (tstx_preq_valid),
      .o_preq_ready     (tstx_preq_ready),
      .i_resp_valid     (tstx_resp_valid),
      .i_resp           (tx_answer_t'(tstx_resp)),
      .o_resp_ready     (tstx_resp_ready),
      .i_fup_valid      (tstx_fup_valid),
      .i_fup            (tx_answer_t'(tstx_fup)),
      .o_fup_ready      (tstx_fup_ready),
      .o_pd_sent_valid  (),
      .o_pd_sent_kind   (),
      .o_pd_sent_seq    (),
      .o_pd_done_valid  (tstx_pd_done_valid),
      .o_pd_done        (tstx_pd_done),
      .o_tx_tvalid      (tstx_tvalid),
      .i_tx_tready      (tstx_tready),
      .o_tx_tdata       (),
      .o_tx_tkeep       (),
      .o_tx_tlast       (tstx_tlast),
      .o_tx_tuser       (),
      .i_tx_sof_valid   (tstx_sof_valid),
      .i_tx_sof_lane    (tstx_sof_lane),
      .o_sts            (tstx_sts)
  );

  assign tstx_pd_done_ok   = tstx_pd_done.ok;
  assign tstx_pd_done_kind = tstx_pd_done.kind;

endmodule
