// Concurrent assertions of the lh_rec_dma_e2e checks, for simulation
module lh_rec_dma_e2e_sva (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input lh_pkg::rec_t     [      lh_pkg::N_FEEDS-1:0] i_mrec,
    input logic             [      lh_pkg::N_FEEDS-1:0] i_hrec_valid,
    input logic             [      lh_pkg::N_FEEDS-1:0] o_hrec_ready,
    input lh_pkg::rec_t     [      lh_pkg::N_FEEDS-1:0] i_hrec,
    input logic             [      lh_pkg::N_FEEDS-1:0] accept,
    input logic             [      lh_pkg::N_FEEDS-1:0] freeze,
    input logic                                         q_pop,
    input lh_rec_dma_pkg::qent_t                        q_data,
    input logic                                         discard,
    input logic                                         o_axi_wvalid,
    input logic                                         i_axi_wready,
    input logic             [   lh_pkg::AXI_DATA_W-1:0] o_axi_wdata,
    input logic             [                     15:0] head,
    input logic             [                     15:0] fetch_idx,
    input logic             [                     15:0] tail_copy,
    input logic             [                     15:0] ring_mask_r
);

  import lh_pkg::*;
  import lh_rec_dma_pkg::*;

  localparam int INSIDE_W = 8;

  // Items of each source between their entry and their pop from the main FIFO
  logic [N_REC_SRC-1:0] enter;
  logic [N_REC_SRC-1:0] leave;
  logic [N_REC_SRC-1:0][INSIDE_W-1:0] inside_r;

  always_comb begin
    for (int source = 0; source < N_REC_SRC; source++) begin
      leave[source] = q_pop && int'(q_data.src) == source;
    end
    for (int feed = 0; feed < N_FEEDS; feed++) begin
      enter[feed] = accept[feed] || freeze[feed];
      enter[N_FEEDS+feed] = i_hrec_valid[feed] && o_hrec_ready[feed];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < N_REC_SRC; source++) begin
      if (!i_rst_n) begin
        inside_r[source] <= '0;
      end else begin
        inside_r[source] <= inside_r[source] + INSIDE_W'(enter[source])
            + INSIDE_W'(source < N_FEEDS && accept[source] && freeze[source]) - INSIDE_W'(leave[source]);
      end
    end
  end

  // Followed records, each picked by its own LFSR as it enters and picked again once it is out. Several
  // are followed at once so that enough of them meet a discard.
  localparam int FOLLOWERS = 4;

  logic [FOLLOWERS-1:0] wrote;
  logic [FOLLOWERS-1:0] discarded;
  int unsigned written_count;
  int unsigned discarded_count;

  for (genvar follower = 0; follower < FOLLOWERS; follower++) begin : g_follow
    logic [15:0] lfsr_r;
    logic [1:0] pick_src;
    logic picked;
    rec_t pick_rec;
    logic [INSIDE_W-1:0] pick_ahead;
    logic track_r;
    logic wait_w_r;
    logic [1:0] track_src_r;
    rec_t track_rec_r;
    logic [INSIDE_W-1:0] ahead_r;
    logic track_leave;

    assign pick_src = lfsr_r[2:1];

    always_comb begin
      pick_ahead = inside_r[pick_src] - INSIDE_W'(leave[pick_src]);
      if (pick_src < 2'(N_FEEDS)) begin
        picked = lfsr_r[0] && accept[pick_src];
        pick_rec = i_mrec[pick_src];
        pick_ahead = pick_ahead + INSIDE_W'(freeze[pick_src]);
      end else begin
        picked = lfsr_r[0] && enter[pick_src];
        pick_rec = i_hrec[pick_src-2'(N_FEEDS)];
      end
    end

    assign track_leave = track_r && leave[track_src_r] && ahead_r == '0;
    assign wrote[follower] = wait_w_r && o_axi_wvalid && i_axi_wready;
    assign discarded[follower] = track_leave && discard;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lfsr_r   <= 16'h3C5A + 16'(follower * 16'h1357);
        track_r  <= 1'b0;
        wait_w_r <= 1'b0;
      end else begin
        lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
        if (!track_r && !wait_w_r && picked) begin
          track_r     <= 1'b1;
          track_src_r <= pick_src;
          track_rec_r <= pick_rec;
          ahead_r     <= pick_ahead;
        end else if (track_r && leave[track_src_r]) begin
          if (ahead_r == '0) begin
            track_r  <= 1'b0;
            wait_w_r <= !discard;
          end else begin
            ahead_r <= ahead_r - 1'b1;
          end
        end else if (wait_w_r && o_axi_wvalid && i_axi_wready) begin
          wait_w_r <= 1'b0;
        end
      end
    end

    // The followed record leaves the main FIFO as itself after exactly the items of its source ahead
    // of it, then waits on W until its beat is taken, unless it was discarded
    a_track_inside :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) track_r |-> ahead_r < inside_r[track_src_r]);
    a_track_pop :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        track_leave |-> !q_data.loss && q_data.rec == track_rec_r);
    a_track_w :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        wait_w_r |-> o_axi_wvalid && o_axi_wdata == AXI_DATA_W'(track_rec_r));
  end

  // Followed records seen out, for the testbench
  initial begin
    written_count   = 0;
    discarded_count = 0;
  end
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      written_count   <= written_count + $countones(wrote);
      discarded_count <= discarded_count + $countones(discarded);
    end
  end

  // The head never passes the fetch index, and the fetch index never passes the tail
  a_head_mask :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (head & ~ring_mask_r) == '0);
  a_index_mask :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (fetch_idx & ~ring_mask_r) == '0 && (tail_copy & ~ring_mask_r) == '0);
  a_head_fetch :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      ((fetch_idx - head) & ring_mask_r) <= ((tail_copy - head) & ring_mask_r));

endmodule

bind lh_rec_dma lh_rec_dma_e2e_sva u_e2e_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_mrec      (i_mrec),
    .i_hrec_valid(i_hrec_valid),
    .o_hrec_ready(o_hrec_ready),
    .i_hrec      (i_hrec),
    .accept      ({u_intake.g_srcq[1].u_srcq.accept, u_intake.g_srcq[0].u_srcq.accept}),
    .freeze      ({u_intake.g_srcq[1].u_srcq.freeze, u_intake.g_srcq[0].u_srcq.freeze}),
    .q_pop       (q_pop),
    .q_data      (q_data),
    .discard     (discard),
    .o_axi_wvalid(o_axi_wvalid),
    .i_axi_wready(i_axi_wready),
    .o_axi_wdata (o_axi_wdata),
    .head        (head),
    .fetch_idx   (u_fetch.fetch_idx_r),
    .tail_copy   (u_fetch.tail_r),
    .ring_mask_r (ring_mask_r)
);
