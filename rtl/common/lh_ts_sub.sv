// Difference of two timestamps as an interval, two pipeline stages.
// The first stage subtracts the ns and subns parts separately, picks the ns difference with or without
// the subns borrow, and finds whether the seconds are equal or one apart with carry-free checks. The
// second stage adds or removes one second in parallel and selects by the seconds relation. No add is
// wider than 33 bits, and none is followed by more than a mux.
module lh_ts_sub
  import lh_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  ts_t   i_a,
    input  ts_t   i_b,
    output logic  o_valid,
    output ival_t o_ival,
    output logic  o_err
);

  localparam int NS_W = 33;
  localparam int EXT_W = 64 - NS_W - SUBNS_W;
  localparam logic signed [NS_W-1:0] NS_SECOND = NS_W'(NS_PER_SEC);

  // Stage one terms
  logic signed [   NS_W-1:0] ns_plain;
  logic signed [   NS_W-1:0] ns_borrowed;
  logic        [  SUBNS_W:0] subns_diff;
  logic                      a_ahead;
  logic                      a_behind;

  // Stage one registers
  logic                      valid_1_r;
  logic signed [   NS_W-1:0] ns_1_r;
  logic        [SUBNS_W-1:0] subns_1_r;
  logic                      sec_same_1_r;
  logic                      sec_ahead_1_r;
  logic                      sec_behind_1_r;
  logic                      ns_ok_1_r;

  // Stage two terms
  logic signed [   NS_W-1:0] ns_plus;
  logic signed [   NS_W-1:0] ns_minus;
  logic signed [   NS_W-1:0] ns_total;

  // Output registers
  logic                      valid_2_r;
  ival_t                     ival_2_r;
  logic                      err_2_r;

  // Stage one: ns and subns differences, and the seconds relation
  assign subns_diff  = {1'b0, i_a.subns} - {1'b0, i_b.subns};
  assign ns_plain    = $signed({1'b0, i_a.ns}) - $signed({1'b0, i_b.ns});
  assign ns_borrowed = $signed({1'b0, i_a.ns}) - $signed({1'b0, i_b.ns}) - NS_W'(1);
  assign a_ahead     = sec_one_ahead(i_a.sec, i_b.sec);
  assign a_behind    = sec_one_ahead(i_b.sec, i_a.sec);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      ns_1_r <= subns_diff[SUBNS_W] ? ns_borrowed : ns_plain;
      subns_1_r <= subns_diff[SUBNS_W-1:0];
      sec_same_1_r <= (i_a.sec == i_b.sec);
      sec_ahead_1_r <= a_ahead;
      sec_behind_1_r <= a_behind;
      ns_ok_1_r <= (i_a.ns < NS_PER_SEC) && (i_b.ns < NS_PER_SEC);
    end
  end

  // Stage two: fold in the seconds relation
  assign ns_plus  = ns_1_r + NS_SECOND;
  assign ns_minus = ns_1_r - NS_SECOND;

  always_comb begin
    if (sec_ahead_1_r) begin
      ns_total = ns_plus;
    end else if (sec_behind_1_r) begin
      ns_total = ns_minus;
    end else begin
      ns_total = ns_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_1_r) begin
      ival_2_r <= {{EXT_W{ns_total[NS_W-1]}}, ns_total, subns_1_r};
      err_2_r  <= !(sec_same_1_r || sec_ahead_1_r || sec_behind_1_r) || !ns_ok_1_r;
    end
  end

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
    end
  end

  assign o_valid = valid_2_r;
  assign o_ival  = ival_2_r;
  assign o_err   = err_2_r;

`ifndef SYNTHESIS
  // Fixed latency, counted from an operation presented out of reset
  a_latency :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n, 1
  ) && $past(
      i_rst_n, 2
  ) |-> o_valid == $past(
      i_valid, 2
  ));

  // The seconds relation is one of three at most
  a_sec_relation :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) valid_1_r |-> $onehot0(
      {sec_same_1_r, sec_ahead_1_r, sec_behind_1_r}
  ));

  // A good result is under two seconds
  a_ival_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_valid && !o_err |-> (o_ival < 2 * $signed(
      IVAL_PER_SEC
  )) && (o_ival > -2 * $signed(
      IVAL_PER_SEC
  )));
`endif

endmodule
