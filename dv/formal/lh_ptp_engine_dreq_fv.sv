// Proof checker of lh_ptp_engine_dreq: one outstanding Delay_Req, its timeout bound and its port identity
module lh_ptp_engine_dreq_fv (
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

  logic started_r = 1'b0;
  logic checking;
  logic open_r;
  logic [31:0] age_seen_r;
  logic ending;
  logic over_bound;
  logic ended_lowered_r;
  logic [79:0] port_seen_r;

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

  // The receive unit accepts a Delay_Resp only for a timed request
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!i_resp_accept || o_state == DREQ_TIMED);
    end
  end

  // Outstanding request and its age, 1 in the cycle after the request and held at all-ones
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

  // Identity of the request cycle
  always_ff @(posedge i_clk) begin
    if (o_dreq_req) begin
      port_seen_r <= i_own_port;
    end
  end

  always_ff @(posedge i_clk) begin
    ended_lowered_r <= i_rst_n && !i_clear && ending && (i_timeout != '0) && (age_seen_r > i_timeout);
  end

  always_comb begin
    if (checking) begin
      // A request goes out only with none outstanding and the transmitter free
      a_one_outstanding : assert (!o_dreq_req || !open_r);
      a_req_not_busy : assert (!o_dreq_req || !i_dreq_busy);

      // An outstanding request ends once its age reaches the register's current value
      a_timeout_bound : assert (!over_bound || ending);

      // State and age agree with the checker
      a_state_open : assert (open_r == (o_state != DREQ_IDLE));
      a_due_idle : assert (!o_due || !open_r);
      a_age : assert (!open_r || age_r == age_seen_r);
      a_age_idle : assert (open_r || age_seen_r == '0);

      // A Delay_Resp is compared with the identity of its request, or with the registers while none is open
      a_port_open : assert (!open_r || o_resp_port == port_seen_r);
      a_port_idle : assert (open_r || o_resp_port == i_own_port);
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (checking) begin
      c_timeout : cover (over_bound && expire && age_seen_r == 32'd3);
      c_lowered : cover (ended_lowered_r);
      c_answered : cover (ending && i_resp_accept);
      c_abandoned : cover (ending && abandon);
      c_port_moved : cover (ending && i_resp_accept && i_own_port != port_seen_r);
    end
  end

endmodule

bind lh_ptp_engine_dreq lh_ptp_engine_dreq_fv u_fv (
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
