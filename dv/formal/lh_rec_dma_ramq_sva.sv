// Concurrent assertions of the lh_rec_dma_ramq proof, for simulation
module lh_rec_dma_ramq_sva #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int ADDR_W  = $clog2(DEPTH)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_push,
    input logic [  WIDTH-1:0] i_data,
    input logic [COUNT_W-1:0] o_count,
    input logic               o_valid,
    input logic               i_ready,
    input logic [  WIDTH-1:0] o_data,
    input logic [ ADDR_W-1:0] wr_ptr_r,
    input logic [ ADDR_W-1:0] rd_ptr_r,
    input logic [COUNT_W-1:0] ram_count_r,
    input logic               inflight_r,
    input logic [        1:0] pf_count,
    input logic [        1:0] pf_rd_ptr,
    input logic [        1:0] pf_wr_ptr,
    input logic [  WIDTH-1:0] pf_entries[3],
    input logic [  WIDTH-1:0] ram_rd_data
);

  localparam int OCC_W = COUNT_W + 1;
  localparam int PREFETCH = 3;

  logic pop;
  logic [OCC_W-1:0] occ_r;
  logic [OCC_W-1:0] near;
  logic track_r;
  logic [WIDTH-1:0] track_data_r;
  logic [OCC_W-1:0] ahead_r;
  logic [1:0] pf_slot;
  int unsigned tracked_count;

  assign pop = o_valid && i_ready;

  // Pushes minus pops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_r + OCC_W'(i_push) - OCC_W'(pop);
    end
  end

  // Followed entry
  lh_follow_sva #(
      .WIDTH(WIDTH),
      .OCC_W(OCC_W),
      .SEED (16'h5A3C)
  ) u_follow (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (i_push),
      .i_pop          (pop),
      .i_data         (i_data),
      .i_occ          (occ_r),
      .o_track        (track_r),
      .o_track_data   (track_data_r),
      .o_ahead        (ahead_r),
      .o_tracked_count(tracked_count)
  );

  assign near = OCC_W'(pf_count) + OCC_W'(inflight_r);
  assign pf_slot = 2'((3'(pf_rd_ptr) + 3'(ahead_r)) % 3'(PREFETCH));

  // Pushed only below DEPTH, which the intake gives
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_push |-> occ_r < OCC_W'(DEPTH));

  // Count and head agree with pushes minus pops
  a_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) OCC_W'(o_count) == occ_r);
  a_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) occ_r <= OCC_W'(DEPTH));
  a_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_valid |-> occ_r != '0);
  a_valid_buffer :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_valid == (pf_count != '0));

  // Storage agrees with the count
  a_split :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) occ_r == OCC_W'(ram_count_r) + near);
  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) near <= OCC_W'(PREFETCH));
  a_ram_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) ram_count_r <= COUNT_W'(DEPTH));
  a_ram_ptr :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      ADDR_W'((OCC_W'(rd_ptr_r) + OCC_W'(ram_count_r)) % OCC_W'(DEPTH)) == wr_ptr_r);
  a_pf_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      2'((3'(pf_rd_ptr) + 3'(pf_count)) % 3'(PREFETCH)) == pf_wr_ptr);

  // The followed entry is held once, in order, with its data
  a_track_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) track_r |-> ahead_r < occ_r);
  a_track_buffer :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      track_r && ahead_r < OCC_W'(pf_count) |-> pf_entries[pf_slot] == track_data_r);
  a_track_read :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      track_r && ahead_r == OCC_W'(pf_count) && inflight_r |-> ram_rd_data == track_data_r);
  a_track_out :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      track_r && pop && ahead_r == '0 |-> o_data == track_data_r);

endmodule

bind lh_rec_dma_ramq lh_rec_dma_ramq_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_push     (i_push),
    .i_data     (i_data),
    .o_count    (o_count),
    .o_valid    (o_valid),
    .i_ready    (i_ready),
    .o_data     (o_data),
    .wr_ptr_r   (wr_ptr_r),
    .rd_ptr_r   (rd_ptr_r),
    .ram_count_r(ram_count_r),
    .inflight_r (inflight_r),
    .pf_count   (pf_count),
    .pf_rd_ptr  (u_prefetch.rd_ptr_r),
    .pf_wr_ptr  (u_prefetch.wr_ptr_r),
    .pf_entries (u_prefetch.entries_r),
    .ram_rd_data(rd_data)
);
