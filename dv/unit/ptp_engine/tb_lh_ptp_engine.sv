// Testbench harness of lh_ptp_engine and its register group: clock, flat ports and cycle watchdog
module tb_lh_ptp_engine;
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_engine_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MSG_W = $bits(ptp_msg_t);
  localparam int DONE_W = $bits(dreq_done_t);
  localparam int MEAS_W = $bits(ptp_meas_t);
  localparam int CFG_W = $bits(engine_cfg_t);
  localparam int STS_W = $bits(engine_sts_t);

  logic                        clk;
  logic                        rst_n;

  // Flat ports, packed and unpacked by the test
  logic        [          3:0] tod_epoch;
  logic        [    CFG_W-1:0] cfg_flat;
  logic        [PORT_ID_W-1:0] own_port;
  logic                        msg_valid;
  logic        [    MSG_W-1:0] msg_flat;
  logic                        dreq_req;
  logic                        dreq_req_q;
  logic                        dreq_busy;
  logic                        dreq_sent_valid;
  logic        [PTP_SEQ_W-1:0] dreq_sent_seq;
  logic                        dreq_done_valid;
  logic        [   DONE_W-1:0] done_flat;
  logic                        meas_valid;
  logic        [   MEAS_W-1:0] meas_flat;
  logic        [    STS_W-1:0] sts_flat;

  // Register group, beside the engine and reading its status
  logic                        csr_wr_en;
  logic        [         15:0] csr_wr_addr;
  logic        [         31:0] csr_wr_data;
  logic        [          3:0] csr_wr_strb;
  logic                        csr_rd_en;
  logic        [         15:0] csr_rd_addr;
  logic        [         31:0] csr_rd_data;
  logic        [    CFG_W-1:0] csr_cfg_flat;
  csr_wr_t                     csr_wr;
  csr_rd_t                     csr_rd;
  engine_cfg_t                 csr_cfg;

  tod_bus_t                    tod;
  ptp_meas_t                   meas;
  engine_sts_t                 sts;

  // Peer delay ports, held in end-to-end mode with the transmitter quiet
  pdelay_sts_t                 pd_sts;
  link_sample_t                link;
  tx_answer_t                  answer;
  tx_answer_t                  answer_fup;
  logic                        p2p;
  logic                        link_valid;
  logic                        preq_valid;
  logic                        resp_valid;
  logic                        fup_valid;
  int unsigned                 cycles;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  always_comb begin
    tod = '0;
    tod.epoch = tod_epoch;
  end

  lh_ptp_engine dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_tod            (tod),
      .i_cfg            (engine_cfg_t'(cfg_flat)),
      .i_pd_cfg         ('0),
      .i_own_port       (own_port),
      .i_msg_valid      (msg_valid),
      .i_msg            (ptp_msg_t'(msg_flat)),
      .o_dreq_req       (dreq_req),
      .i_dreq_busy      (dreq_busy),
      .i_dreq_sent_valid(dreq_sent_valid),
      .i_dreq_sent_seq  (dreq_sent_seq),
      .i_dreq_done_valid(dreq_done_valid),
      .i_dreq_done      (dreq_done_t'(done_flat)),
      .o_preq_valid     (preq_valid),
      .i_preq_ready     (1'b0),
      .o_resp_valid     (resp_valid),
      .o_resp           (answer),
      .i_resp_ready     (1'b0),
      .o_fup_valid      (fup_valid),
      .o_fup            (answer_fup),
      .i_fup_ready      (1'b0),
      .i_pd_sent_valid  (1'b0),
      .i_pd_sent_kind   (TX_DELAY_REQ),
      .i_pd_sent_seq    ('0),
      .i_pd_done_valid  (1'b0),
      .i_pd_done        ('0),
      .o_meas_valid     (meas_valid),
      .o_meas           (meas),
      .o_sts            (sts),
      .o_p2p            (p2p),
      .o_link_valid     (link_valid),
      .o_link           (link),
      .o_pd_sts         (pd_sts)
  );

  assign csr_wr = '{en: csr_wr_en, addr: csr_wr_addr, data: csr_wr_data, strb: csr_wr_strb};
  assign csr_rd = '{en: csr_rd_en, addr: csr_rd_addr};

  lh_csr_engine u_csr (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_wr     (csr_wr),
      .i_rd     (csr_rd),
      .o_rd_data(csr_rd_data),
      .o_cfg    (csr_cfg),
      .i_sts    (sts)
  );

  assign csr_cfg_flat = csr_cfg;
  assign meas_flat = meas;
  assign sts_flat = sts;

  // Request of the cycle just ended, for the test's transmitter stand-in
  always_ff @(posedge clk) begin
    dreq_req_q <= dreq_req;
  end

  // Probes of the same-cycle meetings and of the expiry cycle
  // The directed tests read these counts, so that a test whose timing drifts fails instead of missing its
  // meeting. The compare with 2'd2 is the decision phase of the message unit.
  int unsigned meet_restart_decide;
  int unsigned meet_resp_due;
  int unsigned meet_resp_timeout;
  int unsigned meet_done_due;
  int unsigned meet_done_timeout;
  int unsigned meet_resp_done;
  int unsigned expire_cycle;

  initial begin
    meet_restart_decide = 0;
    meet_resp_due = 0;
    meet_resp_timeout = 0;
    meet_done_due = 0;
    meet_done_timeout = 0;
    meet_resp_done = 0;
    expire_cycle = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.clear && dut.u_rx.phase_r == 2'd2) meet_restart_decide <= meet_restart_decide + 1;
      if (dut.u_dreq.i_resp_accept && dut.u_dreq.timer_out) meet_resp_due <= meet_resp_due + 1;
      if (dut.u_dreq.i_resp_accept && dut.u_dreq.timeout_hit) meet_resp_timeout <= meet_resp_timeout + 1;
      if (dut.u_dreq.done_match && dut.u_dreq.timer_out) meet_done_due <= meet_done_due + 1;
      if (dut.u_dreq.done_match && dut.u_dreq.timeout_hit) meet_done_timeout <= meet_done_timeout + 1;
      if (dut.u_rx.deciding && dut.u_rx.flags_r.is_resp && dut.u_dreq.done_match) begin
        meet_resp_done <= meet_resp_done + 1;
      end
      if (dut.u_dreq.expire) expire_cycle <= cycles;
    end
  end

  // Delay mask of the message last compared
  logic [31:0] sync_mask;
  assign sync_mask = dut.u_rx.o_sync_mask;

  // These tests stay in end-to-end mode, where the peer delay unit must show nothing
  a_e2e_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !p2p && !preq_valid && !resp_valid && !fup_valid && !link_valid && pd_sts.cnt == '0 && !pd_sts.mech_cur);

  // Cycle watchdog over the whole run
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

endmodule
