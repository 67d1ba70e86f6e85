// Lane router from the stamper lane FIFOs to the per-feed matchers.
// Every feed has its own round-robin arbiter over the lane heads whose feed field names it, and one
// output register. A lane is popped only when its feed's register can load, so a head that waits
// holds up its own lane and nothing else.
module lh_lane_route
  import lh_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic  [N_FEED_PORTS-1:0] i_msg_valid,
    output logic  [N_FEED_PORTS-1:0] o_msg_ready,
    input  smsg_t [N_FEED_PORTS-1:0] i_msg,
    output logic  [     N_FEEDS-1:0] o_msg_valid,
    input  logic  [     N_FEEDS-1:0] i_msg_ready,
    output smsg_t [     N_FEEDS-1:0] o_msg
);

  localparam int LANE_IDX_W = $clog2(N_FEED_PORTS);

  logic  [N_FEEDS-1:0][N_FEED_PORTS-1:0] request;
  logic  [N_FEEDS-1:0][N_FEED_PORTS-1:0] grant;
  logic  [N_FEEDS-1:0][  LANE_IDX_W-1:0] grant_idx;
  logic  [N_FEEDS-1:0]                   load;
  logic  [N_FEEDS-1:0]                   take;
  logic  [N_FEEDS-1:0]                   out_valid_r;
  smsg_t [N_FEEDS-1:0]                   out_msg_r;

  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_feed

    // Lane heads addressed to this feed
    for (genvar lane = 0; lane < N_FEED_PORTS; lane++) begin : g_request
      assign request[feed][lane] = i_msg_valid[lane] && (i_msg[lane].feed == 1'(feed));
    end

    assign load[feed] = !out_valid_r[feed] || i_msg_ready[feed];
    assign take[feed] = load[feed] && (|request[feed]);

    lh_rr_arb #(
        .N(N_FEED_PORTS)
    ) u_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (request[feed]),
        .o_gnt    (grant[feed]),
        .o_gnt_idx(grant_idx[feed]),
        .i_accept (take[feed])
    );

    // Output register
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r[feed] <= 1'b0;
      end else if (load[feed]) begin
        out_valid_r[feed] <= |request[feed];
      end
    end

    always_ff @(posedge i_clk) begin
      if (take[feed]) begin
        out_msg_r[feed] <= i_msg[grant_idx[feed]];
      end
    end

  end

  // Lane pops, none in reset
  always_comb begin
    o_msg_ready = '0;
    for (int feed = 0; feed < N_FEEDS; feed++) begin
      if (i_rst_n && load[feed]) begin
        o_msg_ready = o_msg_ready | grant[feed];
      end
    end
  end

  assign o_msg_valid = out_valid_r;
  assign o_msg = out_msg_r;

`ifndef SYNTHESIS
  a_no_pop_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_msg_ready == '0);

  // A lane is taken only from its own head and by its own feed
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (o_msg_ready & ~i_msg_valid) == '0);
  a_grant_feed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (grant[0] & grant[N_FEEDS-1]) == '0);

  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_check
    // Output handshake, which reset empties
    a_out_hold :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        i_rst_n && out_valid_r[feed] && !i_msg_ready[feed] |=> out_valid_r[feed] && $stable(
        out_msg_r[feed]
    ));
    a_out_feed :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        out_valid_r[feed] |-> out_msg_r[feed].feed == 1'(feed));
    // At most one lane per feed per cycle
    a_take_one :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(o_msg_ready & request[feed]));
    // A waiting head is served before any other lane of its feed is served twice
    for (genvar lane = 0; lane < N_FEED_PORTS; lane++) begin : g_fair
      logic [LANE_IDX_W:0] passed_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !request[feed][lane] || (take[feed] && grant[feed][lane])) begin
          passed_r <= '0;
        end else if (take[feed]) begin
          passed_r <= passed_r + 1'b1;
        end
      end

      a_fair :
      assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
          passed_r < (LANE_IDX_W + 1)'(N_FEED_PORTS));
    end
  end
`endif

endmodule
