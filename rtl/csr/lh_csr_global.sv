// Global registers: identity, scratch, interrupts, byte time and line selection
module lh_csr_global
  import lh_pkg::*;
  import lh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    input  logic [       N_IRQ-1:0] i_irq_events,
    output logic                    o_irq,
    output logic [            31:0] o_byte_time,
    output logic [N_FEED_PORTS-1:0] o_line_sel
);

  logic [31:0] scratch_r;
  logic [N_IRQ-1:0] irq_status_r;
  logic [N_IRQ-1:0] irq_status_nxt;
  logic [N_IRQ-1:0] irq_enable_r;
  logic irq_r;
  logic [31:0] byte_time_r;
  logic [N_FEED_PORTS-1:0] line_sel_r;
  csr_word_t clear_bits;
  csr_word_t enable_word;
  csr_word_t line_sel_word;
  csr_word_t rd_word;
  csr_word_t rd_data_r;

  assign clear_bits = ones_written(i_wr.data, i_wr.strb);
  assign enable_word = merge_bytes(csr_word_t'(irq_enable_r), i_wr.data, i_wr.strb);
  assign line_sel_word = merge_bytes(csr_word_t'(line_sel_r), i_wr.data, i_wr.strb);

  // Bits above the implemented fields are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_bits = ^{clear_bits[31:N_IRQ], enable_word[31:N_IRQ], line_sel_word[31:N_FEED_PORTS]};

  // Interrupt status: a source pulse wins over a clear in the same cycle
  always_comb begin
    irq_status_nxt = irq_status_r;
    if (write_hit(i_wr, CSR_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_r & ~clear_bits[N_IRQ-1:0];
    end
    irq_status_nxt = irq_status_nxt | i_irq_events;
  end

  // Writable registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      byte_time_r <= BYTE_TIME_DEFAULT;
      line_sel_r <= LINE_SEL_DEFAULT;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r <= |(irq_status_r & irq_enable_r);
      if (write_hit(i_wr, CSR_SCRATCH)) begin
        scratch_r <= merge_bytes(scratch_r, i_wr.data, i_wr.strb);
      end
      if (write_hit(i_wr, CSR_IRQ_ENABLE)) begin
        irq_enable_r <= enable_word[N_IRQ-1:0];
      end
      if (write_hit(i_wr, CSR_BYTE_TIME)) begin
        byte_time_r <= merge_bytes(byte_time_r, i_wr.data, i_wr.strb);
      end
      if (write_hit(i_wr, CSR_LINE_SEL)) begin
        line_sel_r <= line_sel_word[N_FEED_PORTS-1:0];
      end
    end
  end

  // Read decode
  always_comb begin
    rd_word = '0;
    case (i_rd.addr[CSR_ADDR_W-1:2])
      CSR_ID[CSR_ADDR_W-1:2]:         rd_word = LH_ID_VALUE;
      CSR_VERSION[CSR_ADDR_W-1:2]:    rd_word = LH_VERSION_VALUE;
      CSR_SCRATCH[CSR_ADDR_W-1:2]:    rd_word = scratch_r;
      CSR_IRQ_STATUS[CSR_ADDR_W-1:2]: rd_word = csr_word_t'(irq_status_r);
      CSR_IRQ_ENABLE[CSR_ADDR_W-1:2]: rd_word = csr_word_t'(irq_enable_r);
      CSR_BYTE_TIME[CSR_ADDR_W-1:2]:  rd_word = byte_time_r;
      CSR_LINE_SEL[CSR_ADDR_W-1:2]:   rd_word = csr_word_t'(line_sel_r);
      default:                        rd_word = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_rd.en) begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;
  assign o_irq = irq_r;
  assign o_byte_time = byte_time_r;
  assign o_line_sel = line_sel_r;

`ifndef SYNTHESIS
  // A set status bit stays until cleared by a write of one. The antecedents ask for i_rst_n high,
  // because a reset in that cycle clears the bits.
  for (genvar bit_index = 0; bit_index < N_IRQ; bit_index++) begin : g_sticky
    a_irq_status_sticky :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        (i_rst_n && irq_status_r[bit_index] && !write_hit(
        i_wr, CSR_IRQ_STATUS
    )) |=> irq_status_r[bit_index]);
  end

  // A source pulse always sets its bit
  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && |i_irq_events |=> ((irq_status_r & $past(
      i_irq_events
  )) == $past(
      i_irq_events
  )));
`endif

endmodule
