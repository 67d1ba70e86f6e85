// Testbench harness of lh_ptp_pdelay_resp: clock, flat ports, named counter pulses and cycle watchdog
module tb_lh_ptp_pdelay_resp;
  import lh_pkg::*;
  import lh_engine_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int MSG_W = $bits(ptp_msg_t);
  localparam int ANSWER_W = $bits(tx_answer_t);
  localparam int DONE_W = $bits(tx_done_t);

  logic                        clk;
  logic                        rst_n;
  logic                        clear;
  logic        [          7:0] domain;
  logic        [PORT_ID_W-1:0] own_port;

  // Flat ports, packed and unpacked by the test
  logic                        req_valid;
  logic        [    MSG_W-1:0] req_flat;
  logic                        resp_valid;
  logic        [ ANSWER_W-1:0] resp_flat;
  logic                        resp_ready;
  logic                        fup_valid;
  logic        [ ANSWER_W-1:0] fup_flat;
  logic                        fup_ready;
  logic                        done_valid;
  logic        [   DONE_W-1:0] done_flat;
  logic        [          1:0] waiting;
  logic        [   N_PCNT-1:0] cnt_pulse;

  tx_answer_t                  resp;
  tx_answer_t                  fup;

  // Counter pulses by name, and any pulse of a counter that is not the responder's
  logic                        cnt_domain;
  logic                        cnt_rq_answer;
  logic                        cnt_rq_full;
  logic                        cnt_rq_sof_bad;
  logic                        cnt_rq_loop;
  logic                        cnt_resp_sent;
  logic                        cnt_fup_sent;
  logic                        cnt_no_fup;
  logic                        cnt_fup_abandoned;
  logic                        cnt_foreign;
  logic        [   N_PCNT-1:0] own_counters;

  int unsigned                 cycles;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  lh_ptp_pdelay_resp dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_domain    (domain),
      .i_own_port  (own_port),
      .i_req_valid (req_valid),
      .i_req       (ptp_msg_t'(req_flat)),
      .o_resp_valid(resp_valid),
      .o_resp      (resp),
      .i_resp_ready(resp_ready),
      .o_fup_valid (fup_valid),
      .o_fup       (fup),
      .i_fup_ready (fup_ready),
      .i_done_valid(done_valid),
      .i_done      (tx_done_t'(done_flat)),
      .o_waiting   (waiting),
      .o_cnt_pulse (cnt_pulse)
  );

  assign resp_flat = resp;
  assign fup_flat  = fup;

  always_comb begin
    own_counters = '0;
    own_counters[PCNT_DOMAIN] = 1'b1;
    own_counters[PCNT_RQ_ANSWER] = 1'b1;
    own_counters[PCNT_RQ_FULL] = 1'b1;
    own_counters[PCNT_RQ_SOF_BAD] = 1'b1;
    own_counters[PCNT_RQ_LOOP] = 1'b1;
    own_counters[PCNT_RESP_SENT] = 1'b1;
    own_counters[PCNT_FUP_SENT] = 1'b1;
    own_counters[PCNT_NO_FUP] = 1'b1;
    own_counters[PCNT_FUP_ABANDONED] = 1'b1;
  end

  assign cnt_domain = cnt_pulse[PCNT_DOMAIN];
  assign cnt_rq_answer = cnt_pulse[PCNT_RQ_ANSWER];
  assign cnt_rq_full = cnt_pulse[PCNT_RQ_FULL];
  assign cnt_rq_sof_bad = cnt_pulse[PCNT_RQ_SOF_BAD];
  assign cnt_rq_loop = cnt_pulse[PCNT_RQ_LOOP];
  assign cnt_resp_sent = cnt_pulse[PCNT_RESP_SENT];
  assign cnt_fup_sent = cnt_pulse[PCNT_FUP_SENT];
  assign cnt_no_fup = cnt_pulse[PCNT_NO_FUP];
  assign cnt_fup_abandoned = cnt_pulse[PCNT_FUP_ABANDONED];
  assign cnt_foreign = |(cnt_pulse & ~own_counters);

  // Cycle watchdog over the whole run
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

endmodule
