// Concurrent assertions of the lh_rec_dma_fetch proof, for simulation
module lh_rec_dma_fetch_sva (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_running,
    input logic        i_clear,
    input logic [15:0] i_ring_mask,
    input logic [15:0] i_tail,
    input logic        i_tail_wr,
    input logic        o_axi_arvalid,
    input logic        i_axi_arready,
    input logic        i_axi_rvalid,
    input logic        i_axi_rlast,
    input logic        o_head_valid,
    input logic        ar_issue,
    input logic [15:0] fetch_idx_r,
    input logic [15:0] resp_idx_r,
    input logic [15:0] tail_r,
    input logic [ 3:0] cache_count_r,
    input logic [ 3:0] inflight_r
);

  import lh_pkg::*;

  logic restart;
  logic unused_r;
  logic [15:0] mask_last_r;
  logic [15:0] tail_step;
  logic [16:0] posted_r;
  logic [3:0] accepted_r;
  int unsigned stops_seen;
  int unsigned resizes_seen;

  assign restart   = !i_rst_n || i_clear;
  assign tail_step = ((i_tail & i_ring_mask) - tail_r) & i_ring_mask;

  always_ff @(posedge i_clk) begin
    mask_last_r <= i_ring_mask;
    if (restart) begin
      unused_r <= 1'b1;
    end else if (i_tail_wr) begin
      unused_r <= 1'b0;
    end
    if (restart) begin
      posted_r <= '0;
    end else begin
      posted_r <= posted_r + (i_tail_wr ? 17'(tail_step) : 17'd0) - 17'(ar_issue);
    end
    if (!i_rst_n) begin
      accepted_r <= '0;
    end else begin
      accepted_r <= accepted_r + 4'(o_axi_arvalid && i_axi_arready) - 4'(i_axi_rvalid);
    end
  end

  // Fetches held up by the tail with a read slot free, so that the bound is seen to act
  initial stops_seen = 0;
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_clear && i_running && posted_r == '0 && !o_axi_arvalid
        && (int'(cache_count_r) + int'(inflight_r)) < DESC_CACHE_DEPTH) begin
      stops_seen <= stops_seen + 1;
    end
  end

  // Size changes, so that the rule on them is seen to act
  initial resizes_seen = 0;
  always_ff @(posedge i_clk) begin
    if (i_rst_n && unused_r && i_ring_mask != mask_last_r) begin
      resizes_seen <= resizes_seen + 1;
    end
  end

  // Environment: a power-of-two ring resized only while unused (from a reset or a clear up to the first
  // tail write), a tail that never laps, single-beat responses to accepted reads, and a clear only from a
  // drained and stopped ring
  a_mask_shape :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (i_ring_mask & (i_ring_mask + 1'b1)) == '0);
  a_mask_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !unused_r |-> i_ring_mask == mask_last_r);
  a_tail_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_tail_wr && !i_clear |-> posted_r + 17'(tail_step) <= 17'(i_ring_mask));
  a_r_accepted :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_axi_rvalid |-> accepted_r != '0 && i_axi_rlast);
  a_clear_drained :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_clear |-> !i_running && accepted_r == '0 && !o_axi_arvalid);

  // The fetch index never passes the tail
  a_no_pass :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) ar_issue |-> posted_r != '0);
  a_posted :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) posted_r <= 17'(i_ring_mask));
  a_tail_distance :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      16'(posted_r) == ((tail_r - fetch_idx_r) & i_ring_mask));
  a_indices_in_ring :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      ((fetch_idx_r | resp_idx_r | tail_r) & ~i_ring_mask) == '0);

  // An unused ring is at its reset point, so a new size meets no index
  a_unused_at_reset :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      unused_r |-> fetch_idx_r == '0 && resp_idx_r == '0 && tail_r == '0 && posted_r == '0
      && inflight_r == '0 && accepted_r == '0 && cache_count_r == '0);

  // The response index follows the fetch index by the reads in flight
  a_resp_behind :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      ((fetch_idx_r - resp_idx_r) & i_ring_mask) == (16'(inflight_r) & i_ring_mask));
  a_inflight :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) inflight_r == accepted_r + 4'(o_axi_arvalid));
  a_accepted :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(accepted_r) <= DESC_CACHE_DEPTH);
  a_cache_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      int'(cache_count_r) + int'(inflight_r) <= DESC_CACHE_DEPTH);
  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_head_valid == (cache_count_r != '0));

endmodule

bind lh_rec_dma_fetch lh_rec_dma_fetch_sva u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_running    (i_running),
    .i_clear      (i_clear),
    .i_ring_mask  (i_ring_mask),
    .i_tail       (i_tail),
    .i_tail_wr    (i_tail_wr),
    .o_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready),
    .i_axi_rvalid (i_axi_rvalid),
    .i_axi_rlast  (i_axi_rlast),
    .o_head_valid (o_head_valid),
    .ar_issue     (ar_issue),
    .fetch_idx_r  (fetch_idx_r),
    .resp_idx_r   (resp_idx_r),
    .tail_r       (tail_r),
    .cache_count_r(cache_count_r),
    .inflight_r   (inflight_r)
);
