// Record writer registers
module lh_csr_dma
  import lh_pkg::*;
  import lh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    output dma_cfg_t o_dma_cfg,
    input  dma_sts_t i_dma_sts
);

  // Word offsets
  localparam logic [4:0] CTRL = 5'h00;
  localparam logic [4:0] STATUS = 5'h01;
  localparam logic [4:0] RING_BASE_LO = 5'h02;
  localparam logic [4:0] RING_BASE_HI = 5'h03;
  localparam logic [4:0] RING_LOG2 = 5'h04;
  localparam logic [4:0] RING_TAIL = 5'h05;
  localparam logic [4:0] RING_HEAD = 5'h06;
  localparam logic [4:0] FLUSH_TIME = 5'h07;
  localparam logic [4:0] BUF_TIMEOUT = 5'h08;
  localparam logic [4:0] IRQ_COUNT = 5'h09;
  localparam logic [4:0] IRQ_TIME = 5'h0A;
  localparam logic [4:0] ERR_ADDR_LO = 5'h0B;
  localparam logic [4:0] ERR_ADDR_HI = 5'h0C;
  localparam logic [4:0] CNT_RECORDS = 5'h0D;
  localparam logic [4:0] CNT_LOSS_RECORDS = 5'h0E;
  localparam logic [4:0] CNT_DROP0 = 5'h0F;
  localparam logic [4:0] CNT_DROP1 = 5'h10;
  localparam logic [4:0] CNT_LOST_SRC0 = 5'h11;
  localparam logic [4:0] CNT_LOST_SRC1 = 5'h12;
  localparam logic [4:0] CNT_LOST_SRC2 = 5'h13;
  localparam logic [4:0] CNT_LOST_SRC3 = 5'h14;
  localparam logic [4:0] CNT_BURSTS = 5'h15;
  localparam logic [4:0] CNT_BAD_DESC = 5'h16;
  localparam logic [4:0] CNT_COMPLETIONS = 5'h17;
  localparam logic [4:0] CNT_BRESP_ERR = 5'h18;
  localparam logic [4:0] CNT_RRESP_ERR = 5'h19;

  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_RING_RESET = 1;

  // Defaults
  localparam logic [4:0] RING_LOG2_DEFAULT = 5'd1;
  localparam logic [15:0] FLUSH_TIME_DEFAULT = 16'd256;
  localparam logic [31:0] BUF_TIMEOUT_DEFAULT = 32'd33_333;
  localparam logic [7:0] IRQ_COUNT_DEFAULT = 8'd1;
  localparam logic [31:0] IRQ_TIME_DEFAULT = 32'd3_333;

  // Address fields: block in bits 15:7, word in 6:2
  logic wr_block;
  logic [4:0] wr_word;
  csr_word_t ones;

  assign wr_block = i_wr.en && i_wr.addr[CSR_ADDR_W-1:7] == CSR_DMA_BASE[CSR_ADDR_W-1:7];
  assign wr_word = i_wr.addr[6:2];
  assign ones = ones_written(i_wr.data, i_wr.strb);

  logic enable_r;
  logic ring_reset_r;
  logic [31:0] base_lo_stage_r;
  logic [63:0] ring_base_r;
  logic [4:0] ring_log2_r;
  logic [15:0] tail_r;
  logic tail_wr_r;
  logic [15:0] flush_time_r;
  logic [31:0] buf_timeout_r;
  logic [7:0] irq_count_r;
  logic [31:0] irq_time_r;

  csr_word_t ctrl_word;
  csr_word_t base_lo_word;
  csr_word_t base_hi_word;
  csr_word_t ring_log2_word;
  csr_word_t tail_word;
  csr_word_t flush_time_word;
  csr_word_t buf_timeout_word;
  csr_word_t irq_count_word;
  csr_word_t irq_time_word;

  assign ctrl_word = merge_bytes(csr_word_t'(enable_r), i_wr.data, i_wr.strb);
  assign base_lo_word = merge_bytes(base_lo_stage_r, i_wr.data, i_wr.strb);
  assign base_hi_word = merge_bytes(ring_base_r[63:32], i_wr.data, i_wr.strb);
  assign ring_log2_word = merge_bytes(csr_word_t'(ring_log2_r), i_wr.data, i_wr.strb);
  assign tail_word = merge_bytes(csr_word_t'(tail_r), i_wr.data, i_wr.strb);
  assign flush_time_word = merge_bytes(csr_word_t'(flush_time_r), i_wr.data, i_wr.strb);
  assign buf_timeout_word = merge_bytes(buf_timeout_r, i_wr.data, i_wr.strb);
  assign irq_count_word = merge_bytes(csr_word_t'(irq_count_r), i_wr.data, i_wr.strb);
  assign irq_time_word = merge_bytes(irq_time_r, i_wr.data, i_wr.strb);

  // Writable registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      ring_reset_r <= 1'b0;
      base_lo_stage_r <= '0;
      ring_base_r <= '0;
      ring_log2_r <= RING_LOG2_DEFAULT;
      tail_r <= '0;
      tail_wr_r <= 1'b0;
      flush_time_r <= FLUSH_TIME_DEFAULT;
      buf_timeout_r <= BUF_TIMEOUT_DEFAULT;
      irq_count_r <= IRQ_COUNT_DEFAULT;
      irq_time_r <= IRQ_TIME_DEFAULT;
    end else begin
      ring_reset_r <= wr_block && wr_word == CTRL && ones[CTRL_RING_RESET];
      tail_wr_r <= wr_block && wr_word == RING_TAIL;
      if (wr_block && wr_word == CTRL) enable_r <= ctrl_word[CTRL_ENABLE];
      if (wr_block && wr_word == RING_BASE_LO) base_lo_stage_r <= base_lo_word;
      if (wr_block && wr_word == RING_BASE_HI) ring_base_r <= {base_hi_word, base_lo_stage_r};
      if (wr_block && wr_word == RING_LOG2) ring_log2_r <= ring_log2_word[4:0];
      if (wr_block && wr_word == RING_TAIL) tail_r <= tail_word[15:0];
      if (wr_block && wr_word == FLUSH_TIME) flush_time_r <= flush_time_word[15:0];
      if (wr_block && wr_word == BUF_TIMEOUT) buf_timeout_r <= buf_timeout_word;
      if (wr_block && wr_word == IRQ_COUNT) irq_count_r <= irq_count_word[7:0];
      if (wr_block && wr_word == IRQ_TIME) irq_time_r <= irq_time_word;
    end
  end

  always_comb begin
    o_dma_cfg.enable = enable_r;
    o_dma_cfg.ring_reset = ring_reset_r;
    o_dma_cfg.ring_base = ring_base_r;
    o_dma_cfg.ring_log2 = ring_log2_r;
    o_dma_cfg.tail = tail_r;
    o_dma_cfg.tail_wr = tail_wr_r;
    o_dma_cfg.flush_time = flush_time_r;
    o_dma_cfg.buf_timeout = buf_timeout_r;
    o_dma_cfg.irq_count = irq_count_r;
    o_dma_cfg.irq_time = irq_time_r;
  end

  // Read decode
  logic rd_block;
  csr_word_t rd_word;
  csr_word_t rd_data_r;

  assign rd_block = i_rd.addr[CSR_ADDR_W-1:7] == CSR_DMA_BASE[CSR_ADDR_W-1:7];

  always_comb begin
    rd_word = '0;
    if (rd_block) begin
      case (i_rd.addr[6:2])
        CTRL:             rd_word = csr_word_t'(enable_r);
        STATUS:           rd_word = {16'h0, i_dma_sts.err_code, 6'h0, i_dma_sts.state};
        RING_BASE_LO:     rd_word = ring_base_r[31:0];
        RING_BASE_HI:     rd_word = ring_base_r[63:32];
        RING_LOG2:        rd_word = csr_word_t'(ring_log2_r);
        RING_TAIL:        rd_word = csr_word_t'(tail_r);
        RING_HEAD:        rd_word = csr_word_t'(i_dma_sts.head);
        FLUSH_TIME:       rd_word = csr_word_t'(flush_time_r);
        BUF_TIMEOUT:      rd_word = buf_timeout_r;
        IRQ_COUNT:        rd_word = csr_word_t'(irq_count_r);
        IRQ_TIME:         rd_word = irq_time_r;
        ERR_ADDR_LO:      rd_word = i_dma_sts.err_addr[31:0];
        ERR_ADDR_HI:      rd_word = i_dma_sts.err_addr[63:32];
        CNT_RECORDS:      rd_word = i_dma_sts.cnt_records;
        CNT_LOSS_RECORDS: rd_word = i_dma_sts.cnt_loss_records;
        CNT_DROP0:        rd_word = i_dma_sts.cnt_drop[0];
        CNT_DROP1:        rd_word = i_dma_sts.cnt_drop[1];
        CNT_LOST_SRC0:    rd_word = i_dma_sts.cnt_lost[0];
        CNT_LOST_SRC1:    rd_word = i_dma_sts.cnt_lost[1];
        CNT_LOST_SRC2:    rd_word = i_dma_sts.cnt_lost[2];
        CNT_LOST_SRC3:    rd_word = i_dma_sts.cnt_lost[3];
        CNT_BURSTS:       rd_word = i_dma_sts.cnt_bursts;
        CNT_BAD_DESC:     rd_word = i_dma_sts.cnt_bad_desc;
        CNT_COMPLETIONS:  rd_word = i_dma_sts.cnt_completions;
        CNT_BRESP_ERR:    rd_word = i_dma_sts.cnt_bresp_err;
        CNT_RRESP_ERR:    rd_word = i_dma_sts.cnt_rresp_err;
        default:          rd_word = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd.en) begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_bits = ^{
      ones[31:2],
      ones[0],
      ctrl_word[31:1],
      ring_log2_word[31:5],
      tail_word[31:16],
      flush_time_word[31:16],
      irq_count_word[31:8],
      i_dma_sts.evt_done,
      i_dma_sts.evt_err,
      i_dma_sts.evt_drop
  };

`ifndef SYNTHESIS
  // The ring base changes only on a write of its high word, or by reset in the cycle before
  a_base_commit_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      ring_base_r
  ) |-> $past(
      wr_block && wr_word == RING_BASE_HI
  ));
  a_command_pulses :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (ring_reset_r || tail_wr_r) |=> !(ring_reset_r || tail_wr_r));
`endif

endmodule
