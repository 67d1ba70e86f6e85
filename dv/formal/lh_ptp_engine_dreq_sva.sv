// Concurrent assertions of the lh_ptp_engine_dreq proof, for simulation
module lh_ptp_engine_dreq_sva (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_clear,
    input logic                       [31:0] i_timeout,
    input logic                              i_resp_accept,
    input logic                              o_dreq_req,
    input logic                              i_dreq_busy,
    input lh_engine_pkg::dreq_state_e        o_state,
    input logic                              o_due,
    input logic                       [31:0] age_r,
    input logic                              expire,
    input logic                              abandon,
    input logic                       [79:0] i_own_port,
    input logic                       [79:0] o_resp_port
);

  import lh_engine_pkg::*;

  logic open_r;
  logic [31:0] age_seen_r;
  logic ending;
  logic over_bound;
  logic [79:0] port_seen_r;
  int unsigned requests_seen;
  int unsigned timeouts_seen;
  int unsigned moved_seen;

  assign ending = open_r && (expire || abandon || i_resp_accept);
  assign over_bound = open_r && (i_timeout != '0) && (age_seen_r >= i_timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      open_r <= 1'b0;
      age_seen_r <= '0;
    end else if (o_dreq_req) begin
      open_r <= 1'b1;
      age_seen_r <= 32'd1;
    end else if (ending) begin
      open_r <= 1'b0;
      age_seen_r <= '0;
    end else if (open_r && age_seen_r != '1) begin
      age_seen_r <= age_seen_r + 32'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_dreq_req) begin
      port_seen_r <= i_own_port;
    end
  end

  // Requests seen through, those ended by the timeout register, and those answered after an identity write,
  // for the testbench
  initial requests_seen = 0;
  initial timeouts_seen = 0;
  initial moved_seen = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && ending) begin
      requests_seen <= requests_seen + 1;
    end
    if (i_rst_n && over_bound && expire) begin
      timeouts_seen <= timeouts_seen + 1;
    end
    if (i_rst_n && ending && i_resp_accept && i_own_port != port_seen_r) begin
      moved_seen <= moved_seen + 1;
    end
  end

  // The receive unit accepts a Delay_Resp only for a timed request
  a_resp_timed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_resp_accept |-> o_state == DREQ_TIMED);

  // One request outstanding, sent only to a free transmitter
  a_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_dreq_req |-> !open_r);
  a_req_not_busy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_dreq_req |-> !i_dreq_busy);
  a_req_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_dreq_req && !i_clear |=> o_state != DREQ_IDLE);

  // The timeout bound, against the register's current value
  a_timeout_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) over_bound |-> ending);
  a_timeout_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) over_bound && !i_clear |=> o_state == DREQ_IDLE);

  // State and age agree with the checker
  a_state_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) open_r == (o_state != DREQ_IDLE));
  a_due_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_due |-> !open_r);
  a_age :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) open_r |-> age_r == age_seen_r);

  // A Delay_Resp is compared with the identity of its request, or with the registers while none is open
  a_port_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) open_r |-> o_resp_port == port_seen_r);
  a_port_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !open_r |-> o_resp_port == i_own_port);

endmodule

bind lh_ptp_engine_dreq lh_ptp_engine_dreq_sva u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (i_clear),
    .i_timeout    (i_timeout),
    .i_resp_accept(i_resp_accept),
    .o_dreq_req   (o_dreq_req),
    .i_dreq_busy  (i_dreq_busy),
    .o_state      (o_state),
    .o_due        (o_due),
    .age_r        (age_r),
    .expire       (expire),
    .abandon      (abandon),
    .i_own_port   (i_own_port),
    .o_resp_port  (o_resp_port)
);
