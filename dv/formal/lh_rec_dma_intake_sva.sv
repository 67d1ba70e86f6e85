// Concurrent assertions of the lh_rec_dma_intake proof, for simulation
module lh_rec_dma_intake_sva (
    input logic                                                     i_clk,
    input logic                                                     i_rst_n,
    input logic                                                     i_running,
    input logic                  [             lh_pkg::N_FEEDS-1:0] i_hrec_valid,
    input logic                  [             lh_pkg::N_FEEDS-1:0] o_hrec_ready,
    input lh_pkg::rec_t          [             lh_pkg::N_FEEDS-1:0] i_hrec,
    input logic                  [lh_rec_dma_pkg::MAIN_COUNT_W-1:0] i_q_count,
    input logic                                                     o_q_push,
    input lh_rec_dma_pkg::qent_t                                    o_q_data,
    input logic                  [             lh_pkg::N_FEEDS-1:0] head_valid,
    input lh_pkg::rec_t          [             lh_pkg::N_FEEDS-1:0] head_rec,
    input logic                  [             lh_pkg::N_FEEDS-1:0] head_loss,
    input logic                  [             lh_pkg::N_FEEDS-1:0] head_pop
);

  import lh_pkg::*;
  import lh_rec_dma_pkg::*;

  localparam int PASS_W = 2;

  logic match_take;
  logic hist_take;
  logic room;
  int takes;
  logic stage_r;
  qent_t stage_expect_r;
  qent_t take_entry;
  logic [N_FEEDS-1:0][PASS_W-1:0] passed_r;

  assign match_take = |head_pop;
  assign hist_take = |(o_hrec_ready & i_hrec_valid);
  assign room = (int'(i_q_count) + int'(stage_r)) < MAIN_DEPTH;

  always_comb begin
    takes = 0;
    take_entry = '0;
    for (int feed = 0; feed < N_FEEDS; feed++) begin
      takes = takes + int'(head_pop[feed]) + int'(o_hrec_ready[feed]);
      if (head_pop[feed]) begin
        take_entry.loss = head_loss[feed];
        take_entry.src  = 2'(feed);
        take_entry.rec  = head_rec[feed];
      end
      if (o_hrec_ready[feed] && i_hrec_valid[feed]) begin
        take_entry.loss = 1'b0;
        take_entry.src  = 2'(N_FEEDS + feed);
        take_entry.rec  = i_hrec[feed];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r        <= i_rst_n && (match_take || hist_take);
    stage_expect_r <= take_entry;
  end

  // Matcher takes that pass a waiting matcher head
  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_passed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !head_valid[feed] || head_pop[feed]) begin
        passed_r[feed] <= '0;
      end else if (match_take) begin
        passed_r[feed] <= passed_r[feed] + 1'b1;
      end
    end

    a_match_fair :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(passed_r[feed]) <= N_FEEDS - 1);
  end

  // Matcher queues strictly ahead, histogram inputs only while running
  a_match_first :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (|o_hrec_ready) |-> !(|head_valid));
  a_hist_running :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (|o_hrec_ready) |-> i_running);

  // Grant shape
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) takes <= 1);
  a_pop_presented :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (head_pop & ~head_valid) == '0);
  a_grant_presented :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (o_hrec_ready & ~i_hrec_valid) == '0);

  // Room, and service of a waiting source
  a_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) match_take || hist_take |-> room);
  a_match_served :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) room && (|head_valid) |-> match_take);
  a_hist_served :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      room && i_running && !(|head_valid) && (|i_hrec_valid) |-> hist_take);

  // The main FIFO never overflows
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_q_push |-> int'(i_q_count) < MAIN_DEPTH);

  // The staged record is the one taken a cycle before
  a_push :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && (match_take || hist_take) |=> o_q_push && o_q_data == $past(
      take_entry
  ));
  a_push_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_q_push |-> stage_r);

endmodule

bind lh_rec_dma_intake lh_rec_dma_intake_sva u_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_running   (i_running),
    .i_hrec_valid(i_hrec_valid),
    .o_hrec_ready(o_hrec_ready),
    .i_hrec      (i_hrec),
    .i_q_count   (i_q_count),
    .o_q_push    (o_q_push),
    .o_q_data    (o_q_data),
    .head_valid  (head_valid),
    .head_rec    (head_rec),
    .head_loss   (head_loss),
    .head_pop    (head_pop)
);
