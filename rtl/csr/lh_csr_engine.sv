// PTP engine registers.
// The master identity commits on MASTER_PORT. Reading MASTER_USE_CLOCK_LO latches the identity in use, and
// reading LAST_T1_NS latches the whole last measurement, so the later words of each group match the first.
module lh_csr_engine
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    output engine_cfg_t o_cfg,
    input  engine_sts_t i_sts
);

  // Addresses
  localparam logic [CSR_ADDR_W-1:0] CTRL = CSR_ENGINE_BASE + 16'h000;
  localparam logic [CSR_ADDR_W-1:0] DOMAIN = CSR_ENGINE_BASE + 16'h004;
  localparam logic [CSR_ADDR_W-1:0] MASTER_CLOCK_LO = CSR_ENGINE_BASE + 16'h008;
  localparam logic [CSR_ADDR_W-1:0] MASTER_CLOCK_HI = CSR_ENGINE_BASE + 16'h00C;
  localparam logic [CSR_ADDR_W-1:0] MASTER_PORT = CSR_ENGINE_BASE + 16'h010;
  localparam logic [CSR_ADDR_W-1:0] DREQ_EVERY = CSR_ENGINE_BASE + 16'h014;
  localparam logic [CSR_ADDR_W-1:0] DREQ_TIMEOUT = CSR_ENGINE_BASE + 16'h018;
  localparam logic [CSR_ADDR_W-1:0] DREQ_SEED = CSR_ENGINE_BASE + 16'h01C;
  localparam logic [CSR_ADDR_W-1:0] STATUS = CSR_ENGINE_BASE + 16'h020;
  localparam logic [CSR_ADDR_W-1:0] MASTER_USE_CLOCK_LO = CSR_ENGINE_BASE + 16'h024;
  localparam logic [CSR_ADDR_W-1:0] MASTER_USE_CLOCK_HI = CSR_ENGINE_BASE + 16'h028;
  localparam logic [CSR_ADDR_W-1:0] MASTER_USE_PORT = CSR_ENGINE_BASE + 16'h02C;
  localparam logic [CSR_ADDR_W-1:0] CNT_FIRST = CSR_ENGINE_BASE + 16'h040;
  localparam logic [CSR_ADDR_W-1:0] LAST_FIRST = CSR_ENGINE_BASE + 16'h100;

  localparam int WORD_W = CSR_ADDR_W - 2;
  localparam int LAST_WORDS = 22;
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_LEARN = 1;
  localparam int CTRL_RESTART = 8;
  localparam logic [7:0] DREQ_EVERY_DEFAULT = 8'd1;

  // Settings
  logic                                          enable_r;
  logic                                          learn_r;
  logic                                          restart_r;
  logic         [           7:0]                 domain_r;
  logic         [          31:0]                 clock_lo_stage_r;
  logic         [          31:0]                 clock_hi_stage_r;
  logic         [ PORT_ID_W-1:0]                 master_port_r;
  logic         [           7:0]                 dreq_every_r;
  logic         [          31:0]                 dreq_timeout_r;
  logic         [          31:0]                 dreq_seed_r;

  // Read latches
  logic         [ PORT_ID_W-1:0]                 master_use_latch_r;
  engine_last_t                                  last_latch_r;

  csr_word_t                                     ones;
  csr_word_t                                     new_ctrl;
  csr_word_t                                     new_domain;
  csr_word_t                                     new_clock_lo;
  csr_word_t                                     new_clock_hi;
  csr_word_t                                     new_port;
  csr_word_t                                     new_every;
  csr_word_t                                     new_timeout;
  csr_word_t                                     new_seed;

  logic         [LAST_WORDS-1:0][CSR_DATA_W-1:0] last_words;

  assign ones = ones_written(i_wr.data, i_wr.strb);
  assign new_ctrl = merge_bytes(csr_word_t'({learn_r, enable_r}), i_wr.data, i_wr.strb);
  assign new_domain = merge_bytes(csr_word_t'(domain_r), i_wr.data, i_wr.strb);
  assign new_clock_lo = merge_bytes(clock_lo_stage_r, i_wr.data, i_wr.strb);
  assign new_clock_hi = merge_bytes(clock_hi_stage_r, i_wr.data, i_wr.strb);
  assign new_port = merge_bytes(csr_word_t'(master_port_r[15:0]), i_wr.data, i_wr.strb);
  assign new_every = merge_bytes(csr_word_t'(dreq_every_r), i_wr.data, i_wr.strb);
  assign new_timeout = merge_bytes(dreq_timeout_r, i_wr.data, i_wr.strb);
  assign new_seed = merge_bytes(dreq_seed_r, i_wr.data, i_wr.strb);

  // Writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      learn_r <= 1'b1;
      restart_r <= 1'b0;
      domain_r <= '0;
      clock_lo_stage_r <= '0;
      clock_hi_stage_r <= '0;
      master_port_r <= '0;
      dreq_every_r <= DREQ_EVERY_DEFAULT;
      dreq_timeout_r <= '0;
      dreq_seed_r <= LFSR_SEED_DEFAULT;
    end else begin
      restart_r <= write_hit(i_wr, CTRL) && ones[CTRL_RESTART];
      if (write_hit(i_wr, CTRL)) begin
        enable_r <= new_ctrl[CTRL_ENABLE];
        learn_r  <= new_ctrl[CTRL_LEARN];
      end
      if (write_hit(i_wr, DOMAIN)) domain_r <= new_domain[7:0];
      if (write_hit(i_wr, MASTER_CLOCK_LO)) clock_lo_stage_r <= new_clock_lo;
      if (write_hit(i_wr, MASTER_CLOCK_HI)) clock_hi_stage_r <= new_clock_hi;
      if (write_hit(i_wr, MASTER_PORT)) begin
        master_port_r <= {clock_hi_stage_r, clock_lo_stage_r, new_port[15:0]};
      end
      if (write_hit(i_wr, DREQ_EVERY)) dreq_every_r <= new_every[7:0];
      if (write_hit(i_wr, DREQ_TIMEOUT)) dreq_timeout_r <= new_timeout;
      if (write_hit(i_wr, DREQ_SEED)) dreq_seed_r <= new_seed;
    end
  end

  always_comb begin
    o_cfg.enable = enable_r;
    o_cfg.restart = restart_r;
    o_cfg.domain = domain_r;
    o_cfg.learn = learn_r;
    o_cfg.master_port = master_port_r;
    o_cfg.dreq_every = dreq_every_r;
    o_cfg.dreq_timeout = dreq_timeout_r;
    o_cfg.dreq_seed = dreq_seed_r;
  end

  // Read latches
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      master_use_latch_r <= '0;
      last_latch_r <= '0;
    end else if (i_rd.en) begin
      if (i_rd.addr[CSR_ADDR_W-1:2] == MASTER_USE_CLOCK_LO[CSR_ADDR_W-1:2]) begin
        master_use_latch_r <= i_sts.master_port;
      end
      if (i_rd.addr[CSR_ADDR_W-1:2] == LAST_FIRST[CSR_ADDR_W-1:2]) begin
        last_latch_r <= i_sts.last;
      end
    end
  end

  // Last measurement words. Word 0 reads the live value, which the latch takes in the same cycle.
  function automatic logic [4*CSR_DATA_W-1:0] ts_words(input ts_t value);
    return {csr_word_t'(value.subns), csr_word_t'(value.sec[47:32]), value.sec[31:0], value.ns};
  endfunction

  always_comb begin
    last_words[3:0] = ts_words(last_latch_r.t1);
    last_words[0] = i_sts.last.t1.ns;
    last_words[7:4] = ts_words(last_latch_r.t2);
    last_words[11:8] = ts_words(last_latch_r.t3);
    last_words[15:12] = ts_words(last_latch_r.t4);
    last_words[16] = last_latch_r.ms[31:0];
    last_words[17] = last_latch_r.ms[63:32];
    last_words[18] = last_latch_r.sm[31:0];
    last_words[19] = last_latch_r.sm[63:32];
    last_words[20] = {last_latch_r.sm_seq_id, last_latch_r.seq_id};
    last_words[21] = {
      16'd0,
      last_latch_r.log_interval,
      last_latch_r.epoch,
      2'd0,
      last_latch_r.sm_fresh,
      last_latch_r.coarse
    };
  end

  // Read decode
  logic      [WORD_W-1:0] word;
  logic      [WORD_W-1:0] cnt_index;
  logic      [WORD_W-1:0] last_index;
  csr_word_t              rd_word;
  csr_word_t              rd_data_r;

  assign word = i_rd.addr[CSR_ADDR_W-1:2];
  assign cnt_index = word - CNT_FIRST[CSR_ADDR_W-1:2];
  assign last_index = word - LAST_FIRST[CSR_ADDR_W-1:2];

  always_comb begin
    rd_word = '0;
    if (word == CTRL[CSR_ADDR_W-1:2]) begin
      rd_word = csr_word_t'({learn_r, enable_r});
    end else if (word == DOMAIN[CSR_ADDR_W-1:2]) begin
      rd_word = csr_word_t'(domain_r);
    end else if (word == MASTER_CLOCK_LO[CSR_ADDR_W-1:2]) begin
      rd_word = master_port_r[47:16];
    end else if (word == MASTER_CLOCK_HI[CSR_ADDR_W-1:2]) begin
      rd_word = master_port_r[79:48];
    end else if (word == MASTER_PORT[CSR_ADDR_W-1:2]) begin
      rd_word = csr_word_t'(master_port_r[15:0]);
    end else if (word == DREQ_EVERY[CSR_ADDR_W-1:2]) begin
      rd_word = csr_word_t'(dreq_every_r);
    end else if (word == DREQ_TIMEOUT[CSR_ADDR_W-1:2]) begin
      rd_word = dreq_timeout_r;
    end else if (word == DREQ_SEED[CSR_ADDR_W-1:2]) begin
      rd_word = dreq_seed_r;
    end else if (word == STATUS[CSR_ADDR_W-1:2]) begin
      rd_word = csr_word_t'({
        i_sts.exchange_pending,
        i_sts.dreq_armed,
        i_sts.dreq_due,
        i_sts.dreq_state != DREQ_IDLE,
        i_sts.dreq_state,
        1'b0,
        i_sts.sync_pending,
        i_sts.master_learned,
        i_sts.master_known
      });
    end else if (word == MASTER_USE_CLOCK_LO[CSR_ADDR_W-1:2]) begin
      rd_word = i_sts.master_port[47:16];
    end else if (word == MASTER_USE_CLOCK_HI[CSR_ADDR_W-1:2]) begin
      rd_word = master_use_latch_r[79:48];
    end else if (word == MASTER_USE_PORT[CSR_ADDR_W-1:2]) begin
      rd_word = csr_word_t'(master_use_latch_r[15:0]);
    end else if (cnt_index < WORD_W'(N_ECNT)) begin
      for (int index = 0; index < N_ECNT; index++) begin
        if (cnt_index == WORD_W'(index)) rd_word = i_sts.cnt[index];
      end
    end else if (last_index < WORD_W'(LAST_WORDS)) begin
      for (int index = 0; index < LAST_WORDS; index++) begin
        if (last_index == WORD_W'(index)) rd_word = last_words[index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd.en) begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;

  // The event pulses go to the interrupt logic, and word 0 of each latched group is read live. Write data
  // beyond a field's width is dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_status;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_status = ^{
      i_sts.evt_discard,
      i_sts.evt_dreq_lost,
      last_latch_r.t1.ns,
      master_use_latch_r[47:16],
      ones[31:CTRL_RESTART+1],
      ones[CTRL_RESTART-1:0],
      new_ctrl[31:CTRL_LEARN+1],
      new_domain[31:8],
      new_port[31:16],
      new_every[31:8]
  };

`ifndef SYNTHESIS
  // The restart bit is a one-cycle pulse
  a_restart_pulse :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) restart_r |=> !restart_r || $past(
      i_wr.en
  ));
`endif

endmodule
