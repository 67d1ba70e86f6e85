// Testbench harness of the PTP engine's peer delay requester: clock, flat ports, take record and cycle watchdog
module tb_lh_ptp_pdelay;
  import lh_pkg::*;
  import lh_engine_pkg::*;

  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int MSG_W = $bits(ptp_msg_t);
  localparam int CFG_W = $bits(engine_cfg_t);
  localparam int PD_CFG_W = $bits(pdelay_cfg_t);
  localparam int DONE_W = $bits(tx_done_t);
  localparam int ANSWER_W = $bits(tx_answer_t);
  localparam int LINK_W = $bits(link_sample_t);
  localparam int STS_W = $bits(engine_sts_t);
  localparam int PD_STS_W = $bits(pdelay_sts_t);
  localparam int MEAS_W = $bits(ptp_meas_t);

  logic                         clk;
  logic                         rst_n;

  // Flat ports, packed and unpacked by the test
  logic         [          3:0] tod_epoch;
  logic         [    CFG_W-1:0] cfg_flat;
  logic         [ PD_CFG_W-1:0] pd_cfg_flat;
  logic         [PORT_ID_W-1:0] own_port;
  logic                         msg_valid;
  logic         [    MSG_W-1:0] msg_flat;
  logic                         dreq_req;
  logic                         preq_valid;
  logic                         preq_ready;
  logic                         resp_valid;
  logic         [ ANSWER_W-1:0] resp_flat;
  logic                         fup_valid;
  logic         [ ANSWER_W-1:0] fup_flat;
  logic                         pd_sent_valid;
  logic         [          1:0] pd_sent_kind;
  logic         [PTP_SEQ_W-1:0] pd_sent_seq;
  logic                         pd_done_valid;
  logic         [   DONE_W-1:0] pd_done_flat;
  logic                         meas_valid;
  logic         [   MEAS_W-1:0] meas_flat;
  logic         [    STS_W-1:0] sts_flat;
  logic         [ PD_STS_W-1:0] pd_sts_flat;
  logic                         p2p;
  logic                         link_valid;
  logic         [   LINK_W-1:0] link_flat;

  tod_bus_t                     tod;
  ptp_meas_t                    meas;
  engine_sts_t                  sts;
  pdelay_sts_t                  pd_sts;
  tx_answer_t                   resp;
  tx_answer_t                   fup;
  link_sample_t                 link;
  int unsigned                  cycles;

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
      .i_pd_cfg         (pdelay_cfg_t'(pd_cfg_flat)),
      .i_own_port       (own_port),
      .i_msg_valid      (msg_valid),
      .i_msg            (ptp_msg_t'(msg_flat)),
      .o_dreq_req       (dreq_req),
      .i_dreq_busy      (1'b0),
      .i_dreq_sent_valid(1'b0),
      .i_dreq_sent_seq  ('0),
      .i_dreq_done_valid(1'b0),
      .i_dreq_done      ('0),
      .o_preq_valid     (preq_valid),
      .i_preq_ready     (preq_ready),
      .o_resp_valid     (resp_valid),
      .o_resp           (resp),
      .i_resp_ready     (1'b0),
      .o_fup_valid      (fup_valid),
      .o_fup            (fup),
      .i_fup_ready      (1'b0),
      .i_pd_sent_valid  (pd_sent_valid),
      .i_pd_sent_kind   (tx_kind_e'(pd_sent_kind)),
      .i_pd_sent_seq    (pd_sent_seq),
      .i_pd_done_valid  (pd_done_valid),
      .i_pd_done        (tx_done_t'(pd_done_flat)),
      .o_meas_valid     (meas_valid),
      .o_meas           (meas),
      .o_sts            (sts),
      .o_p2p            (p2p),
      .o_link_valid     (link_valid),
      .o_link           (link),
      .o_pd_sts         (pd_sts)
  );

  assign meas_flat = meas;
  assign sts_flat = sts;
  assign pd_sts_flat = pd_sts;
  assign link_flat = link;
  assign resp_flat = resp;
  assign fup_flat = fup;

  // Takes and Delay_Req pulses of the cycle just ended, for the test's transmitter stand-in
  logic take_q;
  logic dreq_req_q;

  always_ff @(posedge clk) begin
    take_q <= preq_valid && preq_ready;
    dreq_req_q <= dreq_req;
  end

  // Probes of the close cycle, so that a test whose timing drifts fails instead of missing its meeting
  int unsigned close_count;
  int unsigned meet_close_arrive;

  initial begin
    close_count = 0;
    meet_close_arrive = 0;
  end

  always @(posedge clk) begin
    if (rst_n && dut.u_pdelay.u_req.close) begin
      close_count <= close_count + 1;
      if (dut.u_pdelay.u_req.i_msg_valid) meet_close_arrive <= meet_close_arrive + 1;
    end
  end

  // Cycle watchdog over the whole run
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

endmodule
