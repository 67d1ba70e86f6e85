// PTP engine timestamp arithmetic, a fixed eight-stage pipeline.
// Each operation adds its corrections in two 32-bit halves, adds the sum to the body time with lh_ts_add
// (t1 or t4), and takes the difference with the reference time (ms or sm) by the rules of lh_ts_sub. The
// same ns difference also gives the normalized seconds, ns and subns that a coarse measurement carries.
// The pipeline takes an operation in any cycle and a clear drops everything in flight.
module lh_ptp_engine_arith
  import lh_pkg::*;
  import lh_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic    i_op_valid,
    input eng_op_t i_op,

    output logic     o_res_valid,
    output eng_res_t o_res
);

  localparam int HALF_W = 32;
  localparam int NS_W = 33;
  localparam int SEC_W = 48;
  localparam int SEC_HALF_W = 24;
  localparam int EXT_W = 64 - NS_W - SUBNS_W;
  localparam logic signed [NS_W-1:0] NS_SECOND = NS_W'(NS_PER_SEC);

  // Fields that ride along
  typedef struct packed {
    logic                 resp;
    ts_t                  ref_ts;
    logic [3:0]           ref_epoch;
    logic [PTP_SEQ_W-1:0] seq_id;
    logic signed [7:0]    log_interval;
  } meta_t;

  meta_t                        meta_1_r;
  meta_t                        meta_2_r;
  meta_t                        meta_3_r;
  meta_t                        meta_4_r;
  meta_t                        meta_5_r;
  meta_t                        meta_6_r;
  meta_t                        meta_7_r;

  logic                         valid_1_r;
  logic                         valid_2_r;
  logic                         valid_3_r;
  logic                         valid_4_r;
  logic                         valid_5_r;
  logic                         valid_6_r;
  logic                         valid_7_r;
  logic                         valid_8_r;

  // Stage 1: low half of the correction sum
  logic        [    HALF_W-1:0] corr_b_lo;
  logic        [      HALF_W:0] sum_lo;
  ts_t                          base_1_r;
  logic        [    HALF_W-1:0] sum_lo_1_r;
  logic                         carry_1_r;
  logic        [    HALF_W-1:0] corr_a_hi_1_r;
  logic        [    HALF_W-1:0] corr_b_hi_1_r;

  // Stage 2: high half and signed overflow
  logic        [    HALF_W-1:0] sum_hi;
  ts_t                          base_2_r;
  ival_t                        sum_2_r;
  logic                         overflow_2_r;
  logic                         overflow_3_r;
  logic                         overflow_4_r;

  // Stages 3 and 4: body time plus the sum
  logic                         add_valid;
  ts_t                          add_ts;
  logic                         add_err;

  // Stage 5: operands and the subns difference
  ts_t                          minuend;
  ts_t                          subtrahend;
  logic        [     SUBNS_W:0] subns_diff;
  logic        [     SEC_W-1:0] sec_a_5_r;
  logic        [     SEC_W-1:0] sec_b_5_r;
  logic        [          31:0] ns_a_5_r;
  logic        [          31:0] ns_b_5_r;
  logic        [   SUBNS_W-1:0] subns_5_r;
  logic                         subns_borrow_5_r;
  ts_t                          base_sum_5_r;
  logic                         add_err_5_r;
  ts_t                          base_sum_6_r;
  ts_t                          base_sum_7_r;
  logic                         add_err_6_r;
  logic                         add_err_7_r;

  // Stage 6: ns difference and the seconds relation
  logic signed [      NS_W-1:0] ns_diff;
  logic signed [      NS_W-1:0] ns_6_r;
  logic        [   SUBNS_W-1:0] subns_6_r;
  logic                         sec_same_6_r;
  logic                         sec_ahead_6_r;
  logic                         sec_behind_6_r;
  logic                         ns_ok_6_r;
  logic        [     SEC_W-1:0] sec_a_6_r;
  logic        [     SEC_W-1:0] sec_b_6_r;

  // Stage 7: interval, and the coarse ns and low seconds
  logic signed [      NS_W-1:0] ns_plus;
  logic signed [      NS_W-1:0] ns_minus;
  logic signed [      NS_W-1:0] ns_total;
  logic        [  SEC_HALF_W:0] coarse_sec_lo;
  ival_t                        diff_7_r;
  logic                         diff_err_7_r;
  logic        [   SUBNS_W-1:0] coarse_subns_7_r;
  logic        [          31:0] coarse_ns_7_r;
  logic        [SEC_HALF_W-1:0] coarse_sec_lo_7_r;
  logic                         coarse_borrow_7_r;
  logic        [SEC_HALF_W-1:0] sec_a_hi_7_r;
  logic        [SEC_HALF_W-1:0] sec_b_hi_7_r;

  eng_res_t                     res_8_r;

  // Valid chain, dropped by a clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
      valid_4_r <= 1'b0;
      valid_5_r <= 1'b0;
      valid_6_r <= 1'b0;
      valid_7_r <= 1'b0;
      valid_8_r <= 1'b0;
    end else begin
      valid_1_r <= i_op_valid;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
      valid_4_r <= valid_3_r;
      valid_5_r <= valid_4_r;
      valid_6_r <= valid_5_r;
      valid_7_r <= valid_6_r;
      valid_8_r <= valid_7_r;
    end
  end

  // Meta delay line
  always_ff @(posedge i_clk) begin
    meta_1_r <= '{
        resp: i_op.resp,
        ref_ts: i_op.ref_ts,
        ref_epoch: i_op.ref_epoch,
        seq_id: i_op.seq_id,
        log_interval: i_op.log_interval
    };
    meta_2_r <= meta_1_r;
    meta_3_r <= meta_2_r;
    meta_4_r <= meta_3_r;
    meta_5_r <= meta_4_r;
    meta_6_r <= meta_5_r;
    meta_7_r <= meta_6_r;
  end

  // Stage 1: corr_a + corr_b, or corr_a - corr_b for a Delay_Resp
  assign corr_b_lo = i_op.resp ? ~i_op.corr_b[HALF_W-1:0] : i_op.corr_b[HALF_W-1:0];
  assign sum_lo = {1'b0, i_op.corr_a[HALF_W-1:0]} + {1'b0, corr_b_lo} + {{HALF_W{1'b0}}, i_op.resp};

  always_ff @(posedge i_clk) begin
    base_1_r <= i_op.base;
    sum_lo_1_r <= sum_lo[HALF_W-1:0];
    carry_1_r <= sum_lo[HALF_W];
    corr_a_hi_1_r <= i_op.corr_a[63:HALF_W];
    corr_b_hi_1_r <= i_op.resp ? ~i_op.corr_b[63:HALF_W] : i_op.corr_b[63:HALF_W];
  end

  // Stage 2
  assign sum_hi = corr_a_hi_1_r + corr_b_hi_1_r + {{(HALF_W - 1) {1'b0}}, carry_1_r};

  always_ff @(posedge i_clk) begin
    base_2_r <= base_1_r;
    sum_2_r <= {sum_hi, sum_lo_1_r};
    overflow_2_r <= (corr_a_hi_1_r[HALF_W-1] == corr_b_hi_1_r[HALF_W-1])
        && (sum_hi[HALF_W-1] != corr_a_hi_1_r[HALF_W-1]);
  end

  // Stages 3 and 4: t1 or t4
  lh_ts_add u_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_2_r),
      .i_ts   (base_2_r),
      .i_ival (sum_2_r),
      .o_valid(add_valid),
      .o_ts   (add_ts),
      .o_err  (add_err)
  );

  always_ff @(posedge i_clk) begin
    overflow_3_r <= overflow_2_r;
    overflow_4_r <= overflow_3_r;
  end

  // We do not use lh_ts_sub here. Its first stage feeds the subns borrow straight into the ns subtract,
  // which synthesis builds as one 48-bit ripple with no margin at 3 ns. Registering the borrow leaves one
  // 33-bit add per stage, and stages 5 to 7 keep the latency of the operand stage and lh_ts_sub together.

  // Stage 5: ms = t2 - t1, sm = t4 - t3, subns first
  assign minuend = meta_4_r.resp ? add_ts : meta_4_r.ref_ts;
  assign subtrahend = meta_4_r.resp ? meta_4_r.ref_ts : add_ts;
  assign subns_diff = {1'b0, minuend.subns} - {1'b0, subtrahend.subns};

  always_ff @(posedge i_clk) begin
    sec_a_5_r <= minuend.sec;
    sec_b_5_r <= subtrahend.sec;
    ns_a_5_r <= minuend.ns;
    ns_b_5_r <= subtrahend.ns;
    subns_5_r <= subns_diff[SUBNS_W-1:0];
    subns_borrow_5_r <= subns_diff[SUBNS_W];
    base_sum_5_r <= add_ts;
    add_err_5_r <= add_err || overflow_4_r;
  end

  // Stage 6: a - b - borrow, written as a + ~b + !borrow
  assign ns_diff = {1'b0, ns_a_5_r} + {1'b1, ~ns_b_5_r} + NS_W'(!subns_borrow_5_r);

  always_ff @(posedge i_clk) begin
    ns_6_r <= ns_diff;
    subns_6_r <= subns_5_r;
    sec_same_6_r <= (sec_a_5_r == sec_b_5_r);
    sec_ahead_6_r <= sec_one_ahead(sec_a_5_r, sec_b_5_r);
    sec_behind_6_r <= sec_one_ahead(sec_b_5_r, sec_a_5_r);
    ns_ok_6_r <= (ns_a_5_r < NS_PER_SEC) && (ns_b_5_r < NS_PER_SEC);
    sec_a_6_r <= sec_a_5_r;
    sec_b_6_r <= sec_b_5_r;
  end

  always_ff @(posedge i_clk) begin
    base_sum_6_r <= base_sum_5_r;
    base_sum_7_r <= base_sum_6_r;
    add_err_6_r  <= add_err_5_r;
    add_err_7_r  <= add_err_6_r;
  end

  // Stage 7: fold in the seconds relation
  assign ns_plus  = ns_6_r + NS_SECOND;
  assign ns_minus = ns_6_r - NS_SECOND;

  always_comb begin
    if (sec_ahead_6_r) begin
      ns_total = ns_plus;
    end else if (sec_behind_6_r) begin
      ns_total = ns_minus;
    end else begin
      ns_total = ns_6_r;
    end
  end

  // Coarse: ns back into range, and the low seconds with the ns borrow
  assign coarse_sec_lo = {1'b0, sec_a_6_r[SEC_HALF_W-1:0]} - {1'b0, sec_b_6_r[SEC_HALF_W-1:0]}
      - {{SEC_HALF_W{1'b0}}, ns_6_r[NS_W-1]};

  always_ff @(posedge i_clk) begin
    diff_7_r <= {{EXT_W{ns_total[NS_W-1]}}, ns_total, subns_6_r};
    diff_err_7_r <= !(sec_same_6_r || sec_ahead_6_r || sec_behind_6_r) || !ns_ok_6_r;
    coarse_subns_7_r <= subns_6_r;
    coarse_ns_7_r <= ns_6_r[NS_W-1] ? ns_plus[31:0] : ns_6_r[31:0];
    coarse_sec_lo_7_r <= coarse_sec_lo[SEC_HALF_W-1:0];
    coarse_borrow_7_r <= coarse_sec_lo[SEC_HALF_W];
    sec_a_hi_7_r <= sec_a_6_r[47:SEC_HALF_W];
    sec_b_hi_7_r <= sec_b_6_r[47:SEC_HALF_W];
  end

  // Stage 8: high seconds, and the result
  always_ff @(posedge i_clk) begin
    res_8_r.resp <= meta_7_r.resp;
    res_8_r.range_err <= add_err_7_r || (meta_7_r.resp && diff_err_7_r);
    res_8_r.coarse <= !meta_7_r.resp && diff_err_7_r;
    res_8_r.base_sum <= base_sum_7_r;
    res_8_r.ref_ts <= meta_7_r.ref_ts;
    res_8_r.diff <= diff_7_r;
    res_8_r.coarse_sec <= {
      sec_a_hi_7_r - sec_b_hi_7_r - {{(SEC_HALF_W - 1) {1'b0}}, coarse_borrow_7_r},
      coarse_sec_lo_7_r
    };
    res_8_r.coarse_ns <= coarse_ns_7_r;
    res_8_r.coarse_subns <= coarse_subns_7_r;
    res_8_r.ref_epoch <= meta_7_r.ref_epoch;
    res_8_r.seq_id <= meta_7_r.seq_id;
    res_8_r.log_interval <= meta_7_r.log_interval;
  end

  assign o_res_valid = valid_8_r;
  assign o_res = res_8_r;

`ifndef SYNTHESIS
  // The adder runs in step with the valid chain whenever it holds an operation
  a_add_aligned :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) valid_4_r |-> add_valid);

  // The seconds relation is one of three at most
  a_sec_relation :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) valid_6_r |-> $onehot0(
      {sec_same_6_r, sec_ahead_6_r, sec_behind_6_r}
  ));

  // A good difference is under two seconds
  a_diff_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      valid_7_r && !diff_err_7_r |-> (diff_7_r < 2 * $signed(
      IVAL_PER_SEC
  )) && (diff_7_r > -2 * $signed(
      IVAL_PER_SEC
  )));

  // A coarse result is normalized
  a_coarse_normalized :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_res_valid && o_res.coarse && !o_res.range_err |-> o_res.coarse_ns < NS_PER_SEC);
`endif

endmodule
