// Pairing table: slot states in reset flops, payload in a 1R1W SRAM.
// A read issued in one cycle returns the slot in the next, with the write now in the write stage and
// the write of the cycle before forwarded over the SRAM word, since the SRAM returns old data for a
// word written in the cycle it is read. A flush clears every slot state in one cycle.
module lh_match_table
  import lh_pkg::*;
  import lh_match_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_rd_en,
    input  logic        [WINDOW_W-1:0] i_rd_idx,
    input  logic        [WINDOW_W-1:0] i_s1_idx,
    output slot_state_e                o_state,
    output entry_t                     o_entry,
    input  slot_wr_t                   i_wr,
    // The SRAM copy carries a slot state that only the forwarded copy needs
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_wr_t                   i_wr_ram,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_flush
);

  logic     [ WINDOW-1:0][1:0] state_r;
  slot_wr_t                    wr_prev_r;
  entry_t                      ram_entry;
  logic     [ENTRY_W-1:0]      ram_rd_data;
  logic                        hit_wr;
  logic                        hit_prev;

  // Slot states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= '0;
    end else if (i_wr.en) begin
      state_r[i_wr.idx] <= i_wr.state;
    end
  end

  // Write of the previous cycle, not yet visible in the SRAM read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_prev_r.en <= 1'b0;
    end else begin
      wr_prev_r.en <= i_wr.en && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_prev_r.idx   <= i_wr.idx;
    wr_prev_r.state <= i_wr.state;
    wr_prev_r.entry <= i_wr.entry;
  end

  // Payload
  lh_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(WINDOW)
  ) u_payload (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_ram.en),
      .i_wr_addr(i_wr_ram.idx),
      .i_wr_data(i_wr_ram.entry),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_idx),
      .o_rd_data(ram_rd_data)
  );

  assign ram_entry = entry_t'(ram_rd_data);

  // Forwarding, youngest write first
  assign hit_wr = i_wr.en && (i_wr.idx == i_s1_idx);
  assign hit_prev = wr_prev_r.en && (wr_prev_r.idx == i_s1_idx);

  always_comb begin
    if (hit_wr) begin
      o_state = i_wr.state;
      o_entry = i_wr.entry;
    end else if (hit_prev) begin
      o_state = wr_prev_r.state;
      o_entry = wr_prev_r.entry;
    end else begin
      o_state = slot_state_e'(state_r[i_s1_idx]);
      o_entry = ram_entry;
    end
  end

`ifndef SYNTHESIS
  // State encoding
  a_wr_state_legal :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_wr.en |-> i_wr.state != 2'b11);

  // The SRAM copy of the write matches the one we forward
  a_wr_copy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_wr_ram.en == i_wr.en && (!i_wr.en || i_wr_ram.idx == i_wr.idx && i_wr_ram.entry == i_wr.entry));

  // A flush leaves every slot empty
  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_flush |=> state_r == '0);

  // The previous write has reached the state flops
  a_prev_committed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      wr_prev_r.en |-> state_r[wr_prev_r.idx] == wr_prev_r.state);
`endif

endmodule
