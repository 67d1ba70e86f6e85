// Concurrent assertions of the lh_lane_route proof, for simulation
module lh_lane_route_sva (
    input logic                                                               i_clk,
    input logic                                                               i_rst_n,
    input logic          [lh_pkg::N_FEED_PORTS-1:0]                           i_msg_valid,
    input logic          [lh_pkg::N_FEED_PORTS-1:0]                           o_msg_ready,
    input lh_pkg::smsg_t [lh_pkg::N_FEED_PORTS-1:0]                           i_msg,
    input logic          [     lh_pkg::N_FEEDS-1:0]                           o_msg_valid,
    input logic          [     lh_pkg::N_FEEDS-1:0]                           i_msg_ready,
    input lh_pkg::smsg_t [     lh_pkg::N_FEEDS-1:0]                           o_msg,
    input logic          [     lh_pkg::N_FEEDS-1:0]                           load,
    input logic          [     lh_pkg::N_FEEDS-1:0][lh_pkg::N_FEED_PORTS-1:0] request
);

  import lh_pkg::*;

  localparam int PASS_W = $clog2(N_FEED_PORTS + 1);

  logic [N_FEEDS-1:0] deliver;
  logic [N_FEEDS-1:0][N_FEED_PORTS-1:0] pop_for;
  logic [N_FEEDS-1:0] popped;
  logic [N_FEEDS-1:0][1:0] held_r;
  logic [15:0] lfsr_r;
  logic [$clog2(N_FEED_PORTS)-1:0] pick_lane;
  logic track_r;
  logic track_feed_r;
  smsg_t track_msg_r;
  int unsigned tracked_count;
  logic [N_FEEDS-1:0][N_FEED_PORTS-1:0][PASS_W-1:0] waited_r;

  assign deliver   = o_msg_valid & i_msg_ready;
  assign pick_lane = lfsr_r[2:1];

  always_comb begin
    for (int feed = 0; feed < N_FEEDS; feed++) begin
      for (int lane = 0; lane < N_FEED_PORTS; lane++) begin
        pop_for[feed][lane] = o_msg_ready[lane] && i_msg_valid[lane] && (i_msg[lane].feed == 1'(feed));
      end
      popped[feed] = |pop_for[feed];
    end
  end

  // Followed message, picked by an LFSR and picked again once delivered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r  <= 16'hB400;
      track_r <= 1'b0;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
      if (!track_r && lfsr_r[0] && o_msg_ready[pick_lane] && i_msg_valid[pick_lane]) begin
        track_r      <= 1'b1;
        track_feed_r <= i_msg[pick_lane].feed;
        track_msg_r  <= i_msg[pick_lane];
      end else if (track_r && deliver[track_feed_r]) begin
        track_r <= 1'b0;
      end
    end
  end

  // Followed messages seen delivered, for the testbench
  initial tracked_count = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && track_r && deliver[track_feed_r]) begin
      tracked_count <= tracked_count + 1;
    end
  end

  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_feed_sva
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r[feed] <= '0;
      end else begin
        held_r[feed] <= held_r[feed] + 2'(popped[feed]) - 2'(deliver[feed]);
      end
    end

    a_one_lane :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(pop_for[feed]));
    a_held :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        held_r[feed] <= 2'd1 && o_msg_valid[feed] == held_r[feed][0]);
    a_out_feed :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        o_msg_valid[feed] |-> o_msg[feed].feed == 1'(feed));

    for (genvar lane = 0; lane < N_FEED_PORTS; lane++) begin : g_lane
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !request[feed][lane] || o_msg_ready[lane]) begin
          waited_r[feed][lane] <= '0;
        end else if (load[feed]) begin
          waited_r[feed][lane] <= waited_r[feed][lane] + 1'b1;
        end
      end

      a_wait_bound :
      assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
          int'(waited_r[feed][lane]) <= N_FEED_PORTS - 1);
    end
  end

  // No lane is popped in reset, and only presented heads are popped
  a_no_pop_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_msg_ready == '0);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (o_msg_ready & ~i_msg_valid) == '0);

  // The followed message waits at its own feed's output until it is delivered
  a_track_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      track_r |-> o_msg_valid[track_feed_r] && o_msg[track_feed_r] == track_msg_r);

endmodule

bind lh_lane_route lh_lane_route_sva u_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_msg_valid(i_msg_valid),
    .o_msg_ready(o_msg_ready),
    .i_msg      (i_msg),
    .o_msg_valid(o_msg_valid),
    .i_msg_ready(i_msg_ready),
    .o_msg      (o_msg),
    .load       (load),
    .request    (request)
);
