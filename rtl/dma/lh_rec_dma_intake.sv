// Record intake: the two lossy matcher queues and the two histogram inputs, arbitrated into the main
// FIFO one record per cycle through a register stage. Matcher queues rank strictly above histogram
// inputs, with round robin inside each class. Histogram records are taken only while the ring runs,
// while matcher queues keep draining in every state so that a stopped ring can count their records.
module lh_rec_dma_intake
  import lh_pkg::*;
  import lh_rec_dma_pkg::*;
#(
    parameter int MATCH_QUEUE_DEPTH = MATCH_FIFO_DEPTH,
    parameter int MAIN_FIFO_DEPTH = MAIN_DEPTH
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  ts_t                           i_time,
    input  logic  [             3:0]      i_epoch,
    input  logic                          i_running,
    input  logic  [     N_FEEDS-1:0]      i_mrec_valid,
    input  rec_t  [     N_FEEDS-1:0]      i_mrec,
    output logic  [     N_FEEDS-1:0][4:0] o_mrec_level,
    input  logic  [     N_FEEDS-1:0]      i_hrec_valid,
    output logic  [     N_FEEDS-1:0]      o_hrec_ready,
    input  rec_t  [     N_FEEDS-1:0]      i_hrec,
    // Main FIFO
    input  logic  [MAIN_COUNT_W-1:0]      i_q_count,
    output logic                          o_q_push,
    output qent_t                         o_q_data,
    // Events
    output logic  [     N_FEEDS-1:0]      o_lost,
    output logic  [     N_FEEDS-1:0]      o_drop,
    output logic  [     N_FEEDS-1:0]      o_loss_made,
    output logic                          o_empty
);

  logic [N_FEEDS-1:0] head_valid;
  rec_t [N_FEEDS-1:0] head_rec;
  logic [N_FEEDS-1:0] head_loss;
  logic [N_FEEDS-1:0] head_pop;
  logic [N_FEEDS-1:0] queue_empty;

  localparam int LEVEL_W = $clog2(MATCH_QUEUE_DEPTH + 1);

  logic [N_FEEDS-1:0][LEVEL_W-1:0] queue_level;
  logic space;
  logic backlog;
  logic [N_FEEDS-1:0] match_gnt;
  logic match_idx;
  logic [N_FEEDS-1:0] hist_req;
  logic [N_FEEDS-1:0] hist_gnt;
  logic hist_idx;
  logic match_take;
  logic hist_take;

  logic stage_valid_r;
  qent_t stage_r;

  // Matcher queues
  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_srcq
    lh_rec_dma_srcq #(
        .SOURCE(4'(feed)),
        .DEPTH (MATCH_QUEUE_DEPTH)
    ) u_srcq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_time      (i_time),
        .i_epoch     (i_epoch),
        .i_running   (i_running),
        .i_rec_valid (i_mrec_valid[feed]),
        .i_rec       (i_mrec[feed]),
        .o_level     (queue_level[feed]),
        .o_head_valid(head_valid[feed]),
        .o_head      (head_rec[feed]),
        .o_head_loss (head_loss[feed]),
        .i_head_pop  (head_pop[feed]),
        .o_lost      (o_lost[feed]),
        .o_drop      (o_drop[feed]),
        .o_loss_made (o_loss_made[feed]),
        .o_empty     (queue_empty[feed])
    );
  end

  // Room for the staged record and this one
  assign space = (int'(i_q_count) + int'(stage_valid_r)) < MAIN_FIFO_DEPTH;

  // Levels for the scrubbers
  // Two full bursts waiting in the main FIFO mean the memory side is behind, so we show every matcher queue as
  // full. That closes the scrubbers' gates and leaves the write bandwidth to lookup records, which cannot wait.
  assign backlog = i_q_count >= MAIN_COUNT_W'(MAIN_DEPTH / 4);

  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_level
    assign o_mrec_level[feed] = backlog ? 5'(MATCH_FIFO_DEPTH) : 5'(queue_level[feed]);
  end

  lh_rr_arb #(
      .N(N_FEEDS)
  ) u_match_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (head_valid),
      .o_gnt    (match_gnt),
      .o_gnt_idx(match_idx),
      .i_accept (match_take)
  );

  assign hist_req = (i_running && space && !(|head_valid)) ? i_hrec_valid : '0;

  lh_rr_arb #(
      .N(N_FEEDS)
  ) u_hist_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (hist_req),
      .o_gnt    (hist_gnt),
      .o_gnt_idx(hist_idx),
      .i_accept (hist_take)
  );

  assign match_take = space && (|head_valid);
  assign hist_take = |hist_req;
  assign head_pop = match_take ? match_gnt : '0;
  assign o_hrec_ready = hist_gnt;

  // Stage into the main FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= match_take || hist_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (match_take) begin
      stage_r.loss <= head_loss[match_idx];
      stage_r.src  <= {1'b0, match_idx};
      stage_r.rec  <= head_rec[match_idx];
    end else if (hist_take) begin
      stage_r.loss <= 1'b0;
      stage_r.src  <= {1'b1, hist_idx};
      stage_r.rec  <= i_hrec[hist_idx];
    end
  end

  assign o_q_push = stage_valid_r;
  assign o_q_data = stage_r;
  assign o_empty  = (&queue_empty) && !stage_valid_r;

`ifndef SYNTHESIS
  // Matcher queues always win over histogram inputs
  a_match_first :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (|o_hrec_ready) |-> !(|head_valid));

  // Histogram inputs wait while the ring is not running
  a_hist_running :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (|o_hrec_ready) |-> i_running);

  // One record per cycle
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(match_take && hist_take));

  // Offered histogram records are held until taken
  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_hist_sva
    a_hrec_stable :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        i_rst_n && i_hrec_valid[feed] && !o_hrec_ready[feed] |=> i_hrec_valid[feed]);
  end
`endif

endmodule
