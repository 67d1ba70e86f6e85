// PTP engine timestamp arithmetic, a fixed eight-stage pipeline.
// Each operation adds its corrections in two 32-bit halves, adds the sum to the body time with lh_ts_add
// (t1 or t4), and takes the difference with the reference time with lh_ts_sub (ms or sm). Beside the
// subtractor, three stages form the normalized seconds, ns and subns difference that a coarse measurement
// carries. The pipeline takes an operation in any cycle and a clear drops everything in flight.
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
  localparam int SEC_HALF_W = 24;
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

  // Stage 5: subtractor operands
  ts_t                          minuend_5_r;
  ts_t                          subtrahend_5_r;
  ts_t                          base_sum_5_r;
  logic                         add_err_5_r;
  ts_t                          base_sum_6_r;
  ts_t                          base_sum_7_r;
  logic                         add_err_6_r;
  logic                         add_err_7_r;

  // Stages 6 and 7: difference
  logic                         sub_valid;
  ival_t                        sub_ival;
  logic                         sub_err;

  // Coarse difference, stages 6 to 8
  logic        [     SUBNS_W:0] coarse_subns_diff;
  logic signed [      NS_W-1:0] coarse_ns_plain;
  logic signed [      NS_W-1:0] coarse_ns_borrowed;
  logic        [   SUBNS_W-1:0] coarse_subns_6_r;
  logic signed [      NS_W-1:0] coarse_ns_6_r;
  logic        [          47:0] sec_a_6_r;
  logic        [          47:0] sec_b_6_r;
  logic        [  SEC_HALF_W:0] coarse_sec_lo;
  logic        [   SUBNS_W-1:0] coarse_subns_7_r;
  logic        [          31:0] coarse_ns_7_r;
  logic        [SEC_HALF_W-1:0] coarse_sec_lo_7_r;
  logic                         coarse_borrow_7_r;
  logic        [SEC_HALF_W-1:0] sec_a_hi_7_r;
  logic        [SEC_HALF_W-1:0] sec_b_hi_7_r;
  // The sign bit is always clear once a second has been added back
  // verilator lint_off UNUSEDSIGNAL
  logic signed [      NS_W-1:0] coarse_ns_fixed;
  // verilator lint_on UNUSEDSIGNAL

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

  // Stage 5: ms = t2 - t1, sm = t4 - t3
  always_ff @(posedge i_clk) begin
    minuend_5_r <= meta_4_r.resp ? add_ts : meta_4_r.ref_ts;
    subtrahend_5_r <= meta_4_r.resp ? meta_4_r.ref_ts : add_ts;
    base_sum_5_r <= add_ts;
    add_err_5_r <= add_err || overflow_4_r;
  end

  // Stages 6 and 7
  lh_ts_sub u_sub (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_5_r),
      .i_a    (minuend_5_r),
      .i_b    (subtrahend_5_r),
      .o_valid(sub_valid),
      .o_ival (sub_ival),
      .o_err  (sub_err)
  );

  always_ff @(posedge i_clk) begin
    base_sum_6_r <= base_sum_5_r;
    base_sum_7_r <= base_sum_6_r;
    add_err_6_r  <= add_err_5_r;
    add_err_7_r  <= add_err_6_r;
  end

  // Coarse stage 6: subns, and ns with the subns borrow
  assign coarse_subns_diff = {1'b0, minuend_5_r.subns} - {1'b0, subtrahend_5_r.subns};
  assign coarse_ns_plain = $signed({1'b0, minuend_5_r.ns}) - $signed({1'b0, subtrahend_5_r.ns});
  assign coarse_ns_borrowed = coarse_ns_plain - NS_W'(1);

  always_ff @(posedge i_clk) begin
    coarse_subns_6_r <= coarse_subns_diff[SUBNS_W-1:0];
    coarse_ns_6_r <= coarse_subns_diff[SUBNS_W] ? coarse_ns_borrowed : coarse_ns_plain;
    sec_a_6_r <= minuend_5_r.sec;
    sec_b_6_r <= subtrahend_5_r.sec;
  end

  // Coarse stage 7: ns back into range, and the low seconds with the ns borrow
  assign coarse_ns_fixed = coarse_ns_6_r[NS_W-1] ? coarse_ns_6_r + NS_SECOND : coarse_ns_6_r;
  assign coarse_sec_lo = {1'b0, sec_a_6_r[SEC_HALF_W-1:0]} - {1'b0, sec_b_6_r[SEC_HALF_W-1:0]}
      - {{SEC_HALF_W{1'b0}}, coarse_ns_6_r[NS_W-1]};

  always_ff @(posedge i_clk) begin
    coarse_subns_7_r <= coarse_subns_6_r;
    coarse_ns_7_r <= coarse_ns_fixed[31:0];
    coarse_sec_lo_7_r <= coarse_sec_lo[SEC_HALF_W-1:0];
    coarse_borrow_7_r <= coarse_sec_lo[SEC_HALF_W];
    sec_a_hi_7_r <= sec_a_6_r[47:SEC_HALF_W];
    sec_b_hi_7_r <= sec_b_6_r[47:SEC_HALF_W];
  end

  // Stage 8: high seconds, and the result
  always_ff @(posedge i_clk) begin
    res_8_r.resp <= meta_7_r.resp;
    res_8_r.range_err <= add_err_7_r || (meta_7_r.resp && sub_err);
    res_8_r.coarse <= !meta_7_r.resp && sub_err;
    res_8_r.base_sum <= base_sum_7_r;
    res_8_r.ref_ts <= meta_7_r.ref_ts;
    res_8_r.diff <= sub_ival;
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
  // The adder and subtractor run in step with the valid chain whenever it holds an operation
  a_add_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_4_r |-> add_valid);
  a_sub_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_7_r |-> sub_valid);

  // A coarse result is normalized
  a_coarse_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && o_res.coarse && !o_res.range_err |-> o_res.coarse_ns < NS_PER_SEC);
`endif

endmodule
