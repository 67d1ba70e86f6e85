// Concurrent assertions of the lh_fifo proof, for simulation
module lh_fifo_sva #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_valid,
    input logic               o_ready,
    input logic [  WIDTH-1:0] i_data,
    input logic               o_valid,
    input logic               i_ready,
    input logic [  WIDTH-1:0] o_data,
    input logic [COUNT_W-1:0] o_count,
    input logic [  PTR_W-1:0] wr_ptr_r,
    input logic [  PTR_W-1:0] rd_ptr_r,
    input logic [  WIDTH-1:0] entries_r[DEPTH]
);

  localparam int OCC_W = COUNT_W + 1;

  logic push;
  logic pop;
  logic [OCC_W-1:0] occ_r;
  logic track_r;
  logic [WIDTH-1:0] track_data_r;
  logic [OCC_W-1:0] ahead_r;
  logic [PTR_W-1:0] track_slot;
  int unsigned tracked_count;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  // Pushes minus pops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_r + OCC_W'(push) - OCC_W'(pop);
    end
  end

  // Followed entry
  lh_follow_sva #(
      .WIDTH(WIDTH),
      .OCC_W(OCC_W),
      .SEED (16'hACE1)
  ) u_follow (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (push),
      .i_pop          (pop),
      .i_data         (i_data),
      .i_occ          (occ_r),
      .o_track        (track_r),
      .o_track_data   (track_data_r),
      .o_ahead        (ahead_r),
      .o_tracked_count(tracked_count)
  );

  assign track_slot = PTR_W'((OCC_W'(rd_ptr_r) + ahead_r) % OCC_W'(DEPTH));

  // Count and handshakes agree with pushes minus pops
  a_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) OCC_W'(o_count) == occ_r);
  a_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) occ_r <= OCC_W'(DEPTH));
  a_ready :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_ready == (occ_r < OCC_W'(DEPTH)));
  a_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_valid == (occ_r != '0));

  // Pointers agree with the count
  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (int'(wr_ptr_r) < DEPTH) && (int'(rd_ptr_r) < DEPTH));
  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      PTR_W'((OCC_W'(rd_ptr_r) + occ_r) % OCC_W'(DEPTH)) == wr_ptr_r);

  // The followed entry is held, in order, with its data
  a_track_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) track_r |-> ahead_r < occ_r);
  a_track_data :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      track_r |-> entries_r[track_slot] == track_data_r);
  a_track_out :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      track_r && pop && ahead_r == '0 |-> o_data == track_data_r);

  // A held head does not change
  a_held_stable :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_valid && !i_ready |=> o_valid && o_data == $past(
      o_data
  ));

endmodule

bind lh_fifo lh_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sva (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (i_valid),
    .o_ready  (o_ready),
    .i_data   (i_data),
    .o_valid  (o_valid),
    .i_ready  (i_ready),
    .o_data   (o_data),
    .o_count  (o_count),
    .wr_ptr_r (wr_ptr_r),
    .rd_ptr_r (rd_ptr_r),
    .entries_r(entries_r)
);
