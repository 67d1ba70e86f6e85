// Peer delay registers.
// The settings are plain read-write words for the engine. The words of the last released exchange are read through
// a latch. Reading PDELAY_LAST_SEQ returns the live sequenceId and copies the whole exchange, and the link delay, t1
// to t4, the correction and the responder words then read that copy, so a slow reader cannot mix two exchanges.
module lh_csr_pdelay
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    output pdelay_cfg_t                                  o_cfg,
    input  pdelay_sts_t                                  i_sts,
    input  logic        [TX_PD_CNT_WORDS-1:0][CNT_W-1:0] i_tx_cnt,
    input  logic        [      PTP_SEQ_W-1:0]            i_tx_next_seq,
    input  logic        [          CNT_W-1:0]            i_servo_cnt_link,
    input  logic        [          CNT_W-1:0]            i_servo_cnt_link_drop
);

  // Word offsets inside the group
  localparam int WORD_W = 6;
  localparam int N_WORDS = 1 << WORD_W;
  localparam logic [WORD_W-1:0] DELAY_MECH = 6'h00;
  localparam logic [WORD_W-1:0] DELAY_MECH_CUR = 6'h01;
  localparam logic [WORD_W-1:0] INTERVAL = 6'h02;
  localparam logic [WORD_W-1:0] TIMEOUT = 6'h03;
  localparam logic [WORD_W-1:0] STATUS = 6'h04;
  localparam logic [WORD_W-1:0] LAST_SEQ = 6'h05;
  localparam logic [WORD_W-1:0] LINK_LO = 6'h06;
  localparam logic [WORD_W-1:0] T1_NS = 6'h08;
  localparam logic [WORD_W-1:0] T2_NS = 6'h0C;
  localparam logic [WORD_W-1:0] T3_NS = 6'h10;
  localparam logic [WORD_W-1:0] T4_NS = 6'h14;
  localparam logic [WORD_W-1:0] CORR_LO = 6'h18;
  localparam logic [WORD_W-1:0] RESP_CLOCK_LO = 6'h1A;
  localparam logic [WORD_W-1:0] RESP_PORT = 6'h1C;
  localparam logic [WORD_W-1:0] CNT_FIRST = 6'h20;
  localparam logic [WORD_W-1:0] TX_CNT_FIRST = 6'h38;
  localparam logic [WORD_W-1:0] TX_NEXT_SEQ = 6'h3C;
  localparam logic [WORD_W-1:0] SERVO_CNT_LINK = 6'h3D;
  localparam logic [WORD_W-1:0] SERVO_CNT_LINK_DROP = 6'h3E;

  // Address decode
  logic              wr_block;
  logic [WORD_W-1:0] wr_word;
  logic              rd_block;
  logic [WORD_W-1:0] rd_word_index;

  assign wr_block = i_wr.en && i_wr.addr[CSR_ADDR_W-1:WORD_W+2] == CSR_PDELAY_BASE[CSR_ADDR_W-1:WORD_W+2];
  assign wr_word = i_wr.addr[WORD_W+1:2];
  assign rd_block = i_rd.addr[CSR_ADDR_W-1:WORD_W+2] == CSR_PDELAY_BASE[CSR_ADDR_W-1:WORD_W+2];
  assign rd_word_index = i_rd.addr[WORD_W+1:2];

  // Settings
  logic             mech_r;
  logic      [ 7:0] interval_r;
  logic      [31:0] timeout_r;
  csr_word_t        new_mech;
  csr_word_t        new_interval;
  csr_word_t        new_timeout;

  assign new_mech = merge_bytes(csr_word_t'(mech_r), i_wr.data, i_wr.strb);
  assign new_interval = merge_bytes(csr_word_t'(interval_r), i_wr.data, i_wr.strb);
  assign new_timeout = merge_bytes(timeout_r, i_wr.data, i_wr.strb);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mech_r <= MECH_E2E;
      interval_r <= '0;
      timeout_r <= '0;
    end else if (wr_block) begin
      if (wr_word == DELAY_MECH) mech_r <= new_mech[0];
      if (wr_word == INTERVAL) interval_r <= new_interval[7:0];
      if (wr_word == TIMEOUT) timeout_r <= new_timeout;
    end
  end

  always_comb begin
    o_cfg.mech = mech_r;
    o_cfg.log_interval = interval_r;
    o_cfg.timeout = timeout_r;
  end

  // Exchange latch
  pdelay_last_t last_latch_r;
  logic         latch_take;

  assign latch_take = i_rd.en && rd_block && rd_word_index == LAST_SEQ;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_latch_r <= '0;
    end else if (latch_take) begin
      last_latch_r <= i_sts.last;
    end
  end

  // Read words
  function automatic logic [4*CSR_DATA_W-1:0] ts_words(input ts_t value);
    return {csr_word_t'(value.subns), csr_word_t'(value.sec[47:32]), value.sec[31:0], value.ns};
  endfunction

  logic [N_WORDS-1:0][CSR_DATA_W-1:0] words;

  always_comb begin
    words = '0;
    words[DELAY_MECH] = csr_word_t'(mech_r);
    words[DELAY_MECH_CUR] = csr_word_t'(i_sts.mech_cur);
    words[INTERVAL] = csr_word_t'(interval_r);
    words[TIMEOUT] = timeout_r;
    words[STATUS] = csr_word_t'({
      i_sts.resp_waiting, 2'b00, i_sts.sample_seen, i_sts.req_outstanding
    });
    words[LAST_SEQ] = csr_word_t'(i_sts.last.seq_id);
    words[LINK_LO+:2] = last_latch_r.link;
    words[T1_NS+:4] = ts_words(last_latch_r.t1);
    words[T2_NS+:4] = ts_words(last_latch_r.t2);
    words[T3_NS+:4] = ts_words(last_latch_r.t3);
    words[T4_NS+:4] = ts_words(last_latch_r.t4);
    words[CORR_LO+:2] = last_latch_r.corr;
    words[RESP_CLOCK_LO+:2] = last_latch_r.responder[PORT_ID_W-1:16];
    words[RESP_PORT] = csr_word_t'(last_latch_r.responder[15:0]);
    words[CNT_FIRST+:N_PCNT] = i_sts.cnt;
    words[TX_CNT_FIRST+:TX_PD_CNT_WORDS] = i_tx_cnt;
    words[TX_NEXT_SEQ] = csr_word_t'(i_tx_next_seq);
    words[SERVO_CNT_LINK] = i_servo_cnt_link;
    words[SERVO_CNT_LINK_DROP] = i_servo_cnt_link_drop;
  end

  csr_word_t rd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_r <= '0;
    end else if (i_rd.en) begin
      rd_data_r <= rd_block ? words[rd_word_index] : '0;
    end
  end

  assign o_rd_data = rd_data_r;

  // The sequenceId of the latch is read live, and the event pulses go to the interrupt logic. Write data beyond
  // a field's width is dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_bits = ^{
      last_latch_r.seq_id,
      i_sts.evt_sample,
      i_sts.evt_discard,
      new_mech[31:1],
      new_interval[31:8],
      i_rd.addr[1:0],
      i_wr.addr[1:0]
  };

`ifndef SYNTHESIS
  // Settings change only by a register write, apart from reset in the cycle before
  a_cfg_write_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      o_cfg
  ) |-> $past(
      wr_block
  ));

  // The latch moves only on a read of PDELAY_LAST_SEQ, and then takes the exchange of that cycle
  a_latch_read_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      last_latch_r
  ) |-> $past(
      latch_take
  ));
  a_latch_value :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && latch_take |=> last_latch_r == $past(
      i_sts.last
  ));

  // An address outside the group reads as zero, so the words of all groups can be ORed
  a_outside_zero :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && i_rd.en && !rd_block |=> o_rd_data == '0);
`endif

endmodule
