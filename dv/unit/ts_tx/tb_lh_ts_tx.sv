// Testbench harness of lh_ts_tx behind its register group: clock, time counter, flattened ports and cycle watchdog
module tb_lh_ts_tx;
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_tstx_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;

  logic                       clk;
  logic                       rst_n;

  // Time counter: loads a time, then adds the increment every cycle
  logic                       tod_load;
  logic        [        47:0] tod_load_sec;
  logic        [        31:0] tod_load_ns;
  logic        [        15:0] tod_load_subns;
  logic        [        31:0] tod_inc_ns;
  logic        [        15:0] tod_inc_subns;
  logic        [         3:0] tod_epoch;
  logic        [        47:0] tod_sec;
  logic        [        31:0] tod_ns;
  logic        [        15:0] tod_subns;
  logic        [        31:0] byte_time;

  // Register port
  logic                       wr_en;
  logic        [        15:0] wr_addr;
  logic        [        31:0] wr_data;
  logic        [         3:0] wr_strb;
  logic                       rd_en;
  logic        [        15:0] rd_addr;
  logic        [        31:0] rd_data;

  // Engine side
  logic                       restart;
  logic                       dreq_req;
  logic                       dreq_busy;
  logic                       sent_valid;
  logic        [        15:0] sent_seq;
  logic                       done_valid;
  logic        [        15:0] done_seq;
  logic        [        47:0] done_sec;
  logic        [        31:0] done_ns;
  logic        [        15:0] done_subns;
  logic        [         3:0] done_epoch;
  logic                       done_ok;

  // Peer delay side
  logic        [         7:0] pd_log_interval;
  logic                       preq_valid;
  logic                       preq_ready;
  logic                       resp_valid;
  logic                       resp_ready;
  logic        [        15:0] resp_seq;
  logic        [        79:0] resp_req_port;
  logic        [        47:0] resp_sec;
  logic        [        31:0] resp_ns;
  logic        [        63:0] resp_correction;
  logic                       fup_valid;
  logic                       fup_ready;
  logic        [        15:0] fup_seq;
  logic        [        79:0] fup_req_port;
  logic        [        47:0] fup_sec;
  logic        [        31:0] fup_ns;
  logic        [        63:0] fup_correction;
  logic                       pd_sent_valid;
  logic        [         1:0] pd_sent_kind;
  logic        [        15:0] pd_sent_seq;
  logic                       pd_done_valid;
  logic        [         1:0] pd_done_kind;
  logic        [        15:0] pd_done_seq;
  logic        [        47:0] pd_done_sec;
  logic        [        31:0] pd_done_ns;
  logic        [        15:0] pd_done_subns;
  logic        [         3:0] pd_done_epoch;
  logic                       pd_done_ok;

  // MAC side
  logic                       tx_tvalid;
  logic                       tx_tready;
  logic        [STREAM_W-1:0] tx_tdata;
  logic        [  KEEP_W-1:0] tx_tkeep;
  logic                       tx_tlast;
  logic                       tx_tuser;
  logic                       sof_valid;
  logic        [         3:0] sof_lane;

  // Status beside the registers
  logic                       sts_busy;
  logic        [        15:0] sts_next_seq;
  logic                       evt_abandon;
  logic        [        79:0] cfg_own_port;
  logic        [         7:0] cfg_domain;
  logic        [        15:0] sts_next_pd_seq;
  logic        [        31:0] sts_pd_req_frames;
  logic        [        31:0] sts_pd_resp_frames;
  logic        [        31:0] sts_pd_fup_frames;
  logic        [        31:0] sts_pd_abandoned;

  csr_wr_t                    csr_wr;
  csr_rd_t                    csr_rd;
  tstx_cfg_t                  cfg;
  tstx_sts_t                  sts;
  tod_bus_t                   tod;
  dreq_done_t                 done;
  tx_answer_t                 resp;
  tx_answer_t                 fup;
  tx_done_t                   pd_done;
  tx_kind_e                   pd_sent_kind_e;

  int unsigned                cycles;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // Time counter
  logic [16:0] subns_sum;
  logic [32:0] ns_sum;

  always_comb begin
    subns_sum = {1'b0, tod_subns} + {1'b0, tod_inc_subns};
    ns_sum = {1'b0, tod_ns} + {1'b0, tod_inc_ns} + {32'd0, subns_sum[16]};
  end

  always_ff @(posedge clk) begin
    if (tod_load) begin
      tod_sec   <= tod_load_sec;
      tod_ns    <= tod_load_ns;
      tod_subns <= tod_load_subns;
    end else begin
      tod_subns <= subns_sum[15:0];
      if (ns_sum >= {1'b0, NS_PER_SEC}) begin
        tod_ns  <= 32'(ns_sum - {1'b0, NS_PER_SEC});
        tod_sec <= tod_sec + 48'd1;
      end else begin
        tod_ns <= ns_sum[31:0];
      end
    end
  end

  assign tod.now.sec = tod_sec;
  assign tod.now.ns = tod_ns;
  assign tod.now.subns = tod_subns;
  assign tod.epoch = tod_epoch;
  assign tod.sec_edge = 1'b0;
  assign tod.stepped = 1'b0;

  assign csr_wr.en = wr_en;
  assign csr_wr.addr = wr_addr;
  assign csr_wr.data = wr_data;
  assign csr_wr.strb = wr_strb;
  assign csr_rd.en = rd_en;
  assign csr_rd.addr = rd_addr;

  lh_csr_tstx u_csr (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_wr     (csr_wr),
      .i_rd     (csr_rd),
      .o_rd_data(rd_data),
      .o_cfg    (cfg),
      .i_sts    (sts)
  );

  lh_ts_tx dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_tod            (tod),
      .i_byte_time      (byte_time),
      .i_cfg            (cfg),
      .i_restart        (restart),
      .i_dreq_req       (dreq_req),
      .o_dreq_busy      (dreq_busy),
      .o_dreq_sent_valid(sent_valid),
      .o_dreq_sent_seq  (sent_seq),
      .o_dreq_done_valid(done_valid),
      .o_dreq_done      (done),
      .i_pd_log_interval(pd_log_interval),
      .i_preq_valid     (preq_valid),
      .o_preq_ready     (preq_ready),
      .i_resp_valid     (resp_valid),
      .i_resp           (resp),
      .o_resp_ready     (resp_ready),
      .i_fup_valid      (fup_valid),
      .i_fup            (fup),
      .o_fup_ready      (fup_ready),
      .o_pd_sent_valid  (pd_sent_valid),
      .o_pd_sent_kind   (pd_sent_kind_e),
      .o_pd_sent_seq    (pd_sent_seq),
      .o_pd_done_valid  (pd_done_valid),
      .o_pd_done        (pd_done),
      .o_tx_tvalid      (tx_tvalid),
      .i_tx_tready      (tx_tready),
      .o_tx_tdata       (tx_tdata),
      .o_tx_tkeep       (tx_tkeep),
      .o_tx_tlast       (tx_tlast),
      .o_tx_tuser       (tx_tuser),
      .i_tx_sof_valid   (sof_valid),
      .i_tx_sof_lane    (sof_lane),
      .o_sts            (sts)
  );

  assign resp.seq_id = resp_seq;
  assign resp.req_port = resp_req_port;
  assign resp.body_sec = resp_sec;
  assign resp.body_ns = resp_ns;
  assign resp.correction = resp_correction;
  assign fup.seq_id = fup_seq;
  assign fup.req_port = fup_req_port;
  assign fup.body_sec = fup_sec;
  assign fup.body_ns = fup_ns;
  assign fup.correction = fup_correction;
  assign pd_sent_kind = pd_sent_kind_e;
  assign pd_done_kind = pd_done.kind;
  assign pd_done_seq = pd_done.seq_id;
  assign pd_done_sec = pd_done.egress.sec;
  assign pd_done_ns = pd_done.egress.ns;
  assign pd_done_subns = pd_done.egress.subns;
  assign pd_done_epoch = pd_done.epoch;
  assign pd_done_ok = pd_done.ok;
  assign sts_next_pd_seq = sts.next_pd_seq;
  assign sts_pd_req_frames = sts.cnt_pd_req_frames;
  assign sts_pd_resp_frames = sts.cnt_pd_resp_frames;
  assign sts_pd_fup_frames = sts.cnt_pd_fup_frames;
  assign sts_pd_abandoned = sts.cnt_pd_abandoned;

  assign done_seq = done.seq_id;
  assign done_sec = done.t3.sec;
  assign done_ns = done.t3.ns;
  assign done_subns = done.t3.subns;
  assign done_epoch = done.epoch;
  assign done_ok = done.ok;
  assign sts_busy = sts.busy;
  assign sts_next_seq = sts.next_seq;
  assign evt_abandon = sts.evt_abandon;
  assign cfg_own_port = cfg.own_port;
  assign cfg_domain = cfg.domain;

  // Cycle watchdog over the whole run
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

endmodule
