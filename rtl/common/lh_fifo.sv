// Flop FIFO with first-word fall-through
//
// By default an entry loads only on a push. With LATE_PUSH set, the free entry at the write pointer loads the input
// in every cycle that the queue has room, and a push only moves the pointers and the count. That keeps a push decided
// late in the cycle (from an AXI ready or valid, say) off the enables of wide entries.
module lh_fifo #(
    parameter  int WIDTH     = 8,
    parameter  int DEPTH     = 4,
    parameter  bit LATE_PUSH = 1'b0,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] entries_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  // Handshakes
  assign o_ready = (count_r != FULL_COUNT);
  assign o_valid = (count_r != '0);
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_count = count_r;

  // Head of the queue. With a depth that is not a power of two the pointer can name a missing entry,
  // so the mux is written out and reads zero there.
  if ((1 << PTR_W) == DEPTH) begin : g_head_pow2
    assign o_data = entries_r[rd_ptr_r];
  end else begin : g_head_mux
    always_comb begin
      o_data = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (rd_ptr_r == PTR_W'(entry)) begin
          o_data = entries_r[entry];
        end
      end
    end
  end

  // Occupancy
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      count_r <= count_nxt;
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
    end
  end

  // Storage. While the queue has room the entry at the write pointer holds nothing, so a late push may load it
  // whether or not the push happens.
  logic entry_load;

  assign entry_load = LATE_PUSH ? o_ready : push;

  always_ff @(posedge i_clk) begin
    if (entry_load) begin
      entries_r[wr_ptr_r] <= i_data;
    end
  end

`ifndef SYNTHESIS
  // Occupancy bounds
  if (((1 << COUNT_W) - 1) != DEPTH) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) count_r <= FULL_COUNT);
  end
  if ((1 << PTR_W) != DEPTH) begin : g_ptr_bound
    a_ptr_bound :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        (wr_ptr_r <= LAST_PTR) && (rd_ptr_r <= LAST_PTR));
  end

  // No overflow or underflow
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (count_r == FULL_COUNT) |-> !push);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (count_r == '0) |-> !pop);

  // Pointers agree with the count
  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      ((wr_ptr_r >= rd_ptr_r) ? (COUNT_W'(wr_ptr_r - rd_ptr_r) == count_r
                                 || (count_r == FULL_COUNT && wr_ptr_r == rd_ptr_r))
                              : (COUNT_W'(DEPTH) - COUNT_W'(rd_ptr_r - wr_ptr_r) == count_r)));

  // A pushed entry holds its data until it is popped, and a held output does not change
  a_push_kept :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) push |=> entries_r[$past(
      wr_ptr_r
  )] == $past(
      i_data
  ));
  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
