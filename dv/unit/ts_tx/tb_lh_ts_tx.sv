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

  csr_wr_t                    csr_wr;
  csr_rd_t                    csr_rd;
  tstx_cfg_t                  cfg;
  tstx_sts_t                  sts;
  tod_bus_t                   tod;
  dreq_done_t                 done;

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
