// Lane router harness
`timescale 1ns / 1ps

module tb_lh_lane_route;

  import lh_pkg::*;

  localparam int SMSG_W = $bits(smsg_t);

  logic clk;
  logic rst_n;

  // Reset is held from time zero until the test takes it over
  initial clk = 1'b0;
  initial rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic [N_FEED_PORTS-1:0] in_valid;
  logic [N_FEED_PORTS-1:0] in_ready;
  logic [N_FEED_PORTS-1:0][SMSG_W-1:0] in_msg;
  logic [N_FEEDS-1:0] out_valid;
  logic [N_FEEDS-1:0] out_ready;
  logic [N_FEEDS-1:0][SMSG_W-1:0] out_msg;

  smsg_t [N_FEED_PORTS-1:0] lane_msg;
  smsg_t [N_FEEDS-1:0] route_msg;

  for (genvar lane = 0; lane < N_FEED_PORTS; lane++) begin : g_in
    assign lane_msg[lane] = in_msg[lane];
  end

  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_out
    assign out_msg[feed] = route_msg[feed];
  end

  lh_lane_route u_lane_route (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_msg_valid(in_valid),
      .o_msg_ready(in_ready),
      .i_msg      (lane_msg),
      .o_msg_valid(out_valid),
      .i_msg_ready(out_ready),
      .o_msg      (route_msg)
  );

endmodule
