// Proof checker of lh_rec_dma_fetch: the fetch index never passes the tail, reads and responses in step
module lh_rec_dma_fetch_fv (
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
    input logic        i_head_pop,
    input logic        ar_issue,
    input logic [15:0] fetch_idx_r,
    input logic [15:0] resp_idx_r,
    input logic [15:0] tail_r,
    input logic [ 3:0] cache_count_r,
    input logic [ 3:0] inflight_r
);

  import lh_pkg::*;

  logic started_r = 1'b0;
  logic checking;
  logic restart;
  logic unused_r;
  logic [15:0] mask_last_r;
  logic [15:0] tail_step;
  logic [16:0] posted_r;
  logic [3:0] accepted_r;

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  assign checking = started_r && i_rst_n;
  assign restart  = !i_rst_n || i_clear;

  // The ring size is a power of two. It may change only while the ring is unused, from a reset or a
  // clear up to the first tail write after it, and a tail write holds it from the next cycle, as the
  // top gives.
  always_ff @(posedge i_clk) begin
    mask_last_r <= i_ring_mask;
    if (restart) begin
      unused_r <= 1'b1;
    end else if (i_tail_wr) begin
      unused_r <= 1'b0;
    end
  end

  always_comb begin
    if (started_r) begin
      assume ((i_ring_mask & (i_ring_mask + 1'b1)) == '0);
      if (!unused_r) begin
        assume (i_ring_mask == mask_last_r);
      end
    end
  end

  // Entries the software has posted and the unit has not fetched. The software moves the tail only
  // forward and never by more than the ring can hold.
  assign tail_step = ((i_tail & i_ring_mask) - tail_r) & i_ring_mask;

  always_ff @(posedge i_clk) begin
    if (restart) begin
      posted_r <= '0;
    end else begin
      posted_r <= posted_r + (i_tail_wr ? 17'(tail_step) : 17'd0) - 17'(ar_issue);
    end
  end

  always_comb begin
    if (started_r && !restart && i_tail_wr) begin
      assume (posted_r + 17'(tail_step) <= 17'(i_ring_mask));
    end
  end

  // Reads accepted on AR and not yet answered, one beat each
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
    end else begin
      accepted_r <= accepted_r + 4'(o_axi_arvalid && i_axi_arready) - 4'(i_axi_rvalid);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!i_axi_rvalid || (accepted_r != '0 && i_axi_rlast));
      // A clear comes only from a stopped ring whose reads have drained, as the top waits for it
      assume (!i_clear || (!i_running && accepted_r == '0 && !o_axi_arvalid));
    end
  end

  always_comb begin
    if (checking) begin
      // The fetch index never passes the tail
      a_no_pass : assert (!ar_issue || posted_r != '0);
      a_posted : assert (posted_r <= 17'(i_ring_mask));
      a_tail_distance : assert (16'(posted_r) == ((tail_r - fetch_idx_r) & i_ring_mask));
      a_indices_in_ring : assert (((fetch_idx_r | resp_idx_r | tail_r) & ~i_ring_mask) == '0);

      // An unused ring is at its reset point, so a new size meets no index
      a_unused_at_reset : assert (!unused_r || (fetch_idx_r == '0 && resp_idx_r == '0 && tail_r == '0
          && posted_r == '0 && inflight_r == '0 && accepted_r == '0 && cache_count_r == '0));

      // The response index follows the fetch index by the reads in flight
      a_resp_behind : assert (((fetch_idx_r - resp_idx_r) & i_ring_mask) == (16'(inflight_r) & i_ring_mask));
      a_inflight : assert (inflight_r == accepted_r + 4'(o_axi_arvalid));
      a_accepted : assert (int'(accepted_r) <= DESC_CACHE_DEPTH);
      a_cache_bound : assert (int'(cache_count_r) + int'(inflight_r) <= DESC_CACHE_DEPTH);
      a_head_valid : assert (o_head_valid == (cache_count_r != '0));
    end
  end

  // Fetches after a new size that followed a clear of a used ring
  logic fetched_r;
  logic cleared_r;
  logic resized_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetched_r <= 1'b0;
      cleared_r <= 1'b0;
      resized_r <= 1'b0;
    end else begin
      fetched_r <= fetched_r || ar_issue;
      cleared_r <= cleared_r || (i_clear && fetched_r);
      resized_r <= resized_r || (cleared_r && i_ring_mask != mask_last_r);
    end
  end

  // Reachability: a full cache, a fetch that stops at the tail, and a fetch in a ring resized after use
  always_comb begin
    if (checking) begin
      c_cache_full : cover (int'(cache_count_r) == DESC_CACHE_DEPTH);
      c_at_tail : cover (posted_r == '0 && fetch_idx_r != '0 && inflight_r == '0 && o_head_valid);
      c_resized_fetch : cover (resized_r && ar_issue && fetch_idx_r != '0);
    end
  end

endmodule

bind lh_rec_dma_fetch lh_rec_dma_fetch_fv u_fv (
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
    .i_head_pop   (i_head_pop),
    .ar_issue     (ar_issue),
    .fetch_idx_r  (fetch_idx_r),
    .resp_idx_r   (resp_idx_r),
    .tail_r       (tail_r),
    .cache_count_r(cache_count_r),
    .inflight_r   (inflight_r)
);
