// Proof checker of lh_lane_route: exactly-once delivery and the round-robin bound
module lh_lane_route_fv (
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

  logic started_r = 1'b0;
  logic checking;
  logic [N_FEEDS-1:0] deliver;
  logic [N_FEEDS-1:0][N_FEED_PORTS-1:0] pop_for;
  logic [N_FEEDS-1:0] popped;
  logic [N_FEEDS-1:0][1:0] held_r;

  // Free choice of the message to follow, left undriven for the prover to pick in every cycle
  logic pick;
  logic [$clog2(N_FEED_PORTS)-1:0] pick_lane;

  logic track_r;
  logic done_r;
  logic track_feed_r;
  smsg_t track_msg_r;

  logic [N_FEEDS-1:0][N_FEED_PORTS-1:0][PASS_W-1:0] waited_r;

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
  assign deliver  = o_msg_valid & i_msg_ready;

  // Lanes popped for each feed
  always_comb begin
    for (int feed = 0; feed < N_FEEDS; feed++) begin
      for (int lane = 0; lane < N_FEED_PORTS; lane++) begin
        pop_for[feed][lane] = o_msg_ready[lane] && i_msg_valid[lane] && (i_msg[lane].feed == 1'(feed));
      end
      popped[feed] = |pop_for[feed];
    end
  end

  // Messages popped for a feed and not yet delivered, and at most one lane per feed and cycle
  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_held
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r[feed] <= '0;
      end else begin
        held_r[feed] <= held_r[feed] + 2'(popped[feed]) - 2'(deliver[feed]);
      end
    end

    always_comb begin
      if (checking) begin
        a_one_lane : assert ((pop_for[feed] & (pop_for[feed] - 1'b1)) == '0);
        // Occupancy of the output register follows pops minus deliveries
        a_held : assert (held_r[feed] <= 2'd1 && o_msg_valid[feed] == held_r[feed][0]);
        a_out_feed : assert (!o_msg_valid[feed] || o_msg[feed].feed == 1'(feed));
      end
    end
  end

  // Followed message
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
      done_r  <= 1'b0;
    end else if (!track_r && !done_r && pick && o_msg_ready[pick_lane] && i_msg_valid[pick_lane]) begin
      track_r      <= 1'b1;
      track_feed_r <= i_msg[pick_lane].feed;
      track_msg_r  <= i_msg[pick_lane];
    end else if (track_r && deliver[track_feed_r]) begin
      track_r <= 1'b0;
      done_r  <= 1'b1;
    end
  end

  // Cycles a lane head waits while its feed could take a message
  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_wait
    for (genvar lane = 0; lane < N_FEED_PORTS; lane++) begin : g_lane
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !request[feed][lane] || o_msg_ready[lane]) begin
          waited_r[feed][lane] <= '0;
        end else if (load[feed]) begin
          waited_r[feed][lane] <= waited_r[feed][lane] + 1'b1;
        end
      end

      always_comb begin
        if (checking) begin
          a_wait_bound : assert (int'(waited_r[feed][lane]) <= N_FEED_PORTS - 1);
          a_wait_arb : assert (waited_r[feed][lane] == g_feed[feed].u_arb.u_fv.passed_r[lane]);
        end
      end
    end
  end

  always_comb begin
    // No lane is popped in reset
    if (started_r && !i_rst_n) begin
      a_no_pop_reset : assert (o_msg_ready == '0);
    end

    if (checking) begin
      // Pops only of presented heads
      a_pop_valid : assert ((o_msg_ready & ~i_msg_valid) == '0);

      // The followed message waits at its own feed's output until it is delivered
      if (track_r) begin
        a_track_held : assert (o_msg_valid[track_feed_r] && o_msg[track_feed_r] == track_msg_r);
      end
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (checking) begin
      c_wait_bound : cover (int'(waited_r[0][0]) == N_FEED_PORTS - 1 && o_msg_ready[0]);
      c_held_back : cover (track_r && !i_msg_ready[track_feed_r]);
      c_back_to_back : cover (track_r && deliver[track_feed_r] && popped[track_feed_r]);
    end
  end

endmodule

bind lh_lane_route lh_lane_route_fv u_fv (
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
