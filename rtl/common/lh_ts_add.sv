// Timestamp plus interval, two pipeline stages.
// The first stage adds the interval's ns and subns parts separately, picks the ns sum with or without
// the subns carry, and forms seconds plus and minus one beside it. The second stage normalizes ns
// against one second in either direction and selects the seconds to match. No add is wider than 33
// bits, and none is followed by more than a mux.
module lh_ts_add
  import lh_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  ts_t   i_ts,
    input  ival_t i_ival,
    output logic  o_valid,
    output ts_t   o_ts,
    output logic  o_err
);

  localparam int SEC_W = 48;
  localparam int NS_W = 33;
  localparam int IVAL_NS_HI = SUBNS_W + NS_W - 1;
  localparam ival_t IVAL_MAX = ival_t'(IVAL_PER_SEC);
  localparam logic signed [NS_W-1:0] NS_SECOND = NS_W'(NS_PER_SEC);

  // Stage one terms
  logic signed [   NS_W-1:0] ns_plain;
  logic signed [   NS_W-1:0] ns_carried;
  logic        [  SUBNS_W:0] subns_sum;

  // Stage one registers
  logic                      valid_1_r;
  logic signed [   NS_W-1:0] ns_1_r;
  logic        [SUBNS_W-1:0] subns_1_r;
  logic        [  SEC_W-1:0] sec_1_r;
  logic        [  SEC_W-1:0] sec_plus_1_r;
  logic        [  SEC_W-1:0] sec_minus_1_r;
  logic                      sec_zero_1_r;
  logic                      in_range_1_r;

  // Stage two terms
  logic        [       31:0] ns_up;
  logic signed [   NS_W-1:0] ns_down;
  logic                      borrow;
  logic                      carry;

  // Output registers
  logic                      valid_2_r;
  ts_t                       ts_2_r;
  logic                      err_2_r;

  // Stage one: ns and subns sums, the ns sum taking the subns carry
  assign subns_sum  = {1'b0, i_ts.subns} + {1'b0, i_ival[SUBNS_W-1:0]};
  assign ns_plain   = $signed({1'b0, i_ts.ns}) + $signed(i_ival[IVAL_NS_HI:SUBNS_W]);
  assign ns_carried = $signed({1'b0, i_ts.ns}) + $signed(i_ival[IVAL_NS_HI:SUBNS_W]) + NS_W'(1);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      ns_1_r <= subns_sum[SUBNS_W] ? ns_carried : ns_plain;
      subns_1_r <= subns_sum[SUBNS_W-1:0];
      sec_1_r <= i_ts.sec;
      sec_plus_1_r <= i_ts.sec + 1'b1;
      sec_minus_1_r <= i_ts.sec - 1'b1;
      sec_zero_1_r <= (i_ts.sec == '0);
      in_range_1_r <= (i_ival < IVAL_MAX) && (i_ival > -IVAL_MAX) && (i_ts.ns < NS_PER_SEC);
    end
  end

  // Stage two: normalize ns against one second
  assign ns_up   = ns_1_r[31:0] + NS_PER_SEC;
  assign ns_down = ns_1_r - NS_SECOND;
  assign borrow  = ns_1_r[NS_W-1];
  assign carry   = !ns_down[NS_W-1];

  always_ff @(posedge i_clk) begin
    if (valid_1_r) begin
      ts_2_r.subns <= subns_1_r;
      if (borrow) begin
        ts_2_r.ns  <= ns_up;
        ts_2_r.sec <= sec_minus_1_r;
      end else if (carry) begin
        ts_2_r.ns  <= ns_down[31:0];
        ts_2_r.sec <= sec_plus_1_r;
      end else begin
        ts_2_r.ns  <= ns_1_r[31:0];
        ts_2_r.sec <= sec_1_r;
      end
      err_2_r <= !in_range_1_r || (borrow && sec_zero_1_r);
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
  assign o_ts = ts_2_r;
  assign o_err = err_2_r;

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

  // A good result is normalized
  a_ns_normalized :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_valid && !o_err |-> o_ts.ns < NS_PER_SEC);
`endif

endmodule
