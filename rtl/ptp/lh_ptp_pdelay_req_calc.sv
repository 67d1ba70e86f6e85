// Link delay arithmetic of the peer delay requester, ((t4 - t1) - (t3 - t2) - c1 - c2) >> 1 in six stages.
// The operands are the requester's exchange registers, which hold still from i_start until o_valid, so only
// partial results are registered on the way. Each stage holds one add of 34 bits at most, and the result
// saturates to 64 bits.
module lh_ptp_pdelay_req_calc
  import lh_pkg::*;
  import lh_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic            i_start,
    input ts_t             i_t1,
    input ts_t             i_t4,
    input logic     [47:0] i_t2_sec,
    input logic     [31:0] i_t2_ns,
    input logic     [47:0] i_t3_sec,
    input logic     [31:0] i_t3_ns,
    input ival_t           i_c1,
    input ival_t           i_c2,
    input sec_rel_t        i_rel_41,
    input sec_rel_t        i_rel_32,

    output logic  o_valid,
    output ival_t o_delay,
    output ival_t o_corr
);

  localparam int HALF_W = 32;
  localparam int NS_W = 33;
  localparam int WIDE_W = 34;
  localparam int TOTAL_W = 66;
  localparam logic signed [NS_W-1:0] NS_SECOND = NS_W'(NS_PER_SEC);

  logic                      valid_1_r;
  logic                      valid_2_r;
  logic                      valid_3_r;
  logic                      valid_4_r;
  logic                      valid_5_r;
  logic                      valid_6_r;

  // Stage 1
  logic        [  SUBNS_W:0] subns_diff;
  logic        [   HALF_W:0] corr_lo;
  logic        [SUBNS_W-1:0] subns_1_r;
  logic                      subns_borrow_1_r;
  logic        [ HALF_W-1:0] corr_lo_1_r;
  logic                      corr_carry_1_r;
  sec_rel_t                  rel_41_1_r;
  sec_rel_t                  rel_32_1_r;

  // Stage 2
  logic signed [   NS_W-1:0] ns_41;
  logic signed [   NS_W-1:0] ns_32;
  logic        [ WIDE_W-1:0] corr_hi;
  logic signed [   NS_W-1:0] ns_41_2_r;
  logic signed [   NS_W-1:0] ns_32_2_r;
  logic        [ WIDE_W-1:0] corr_hi_2_r;

  // Stage 3
  logic signed [   NS_W-1:0] total_41;
  logic signed [   NS_W-1:0] total_32;
  logic signed [   NS_W-1:0] total_41_3_r;
  logic signed [   NS_W-1:0] total_32_3_r;

  // Stage 4
  logic signed [ WIDE_W-1:0] turn_ns_4_r;

  // Stages 5 and 6
  logic        [   HALF_W:0] low;
  logic        [ WIDE_W-1:0] high;
  logic        [ HALF_W-1:0] low_5_r;
  logic                      low_carry_5_r;
  logic        [ WIDE_W-1:0] high_6_r;
  logic        [ HALF_W-1:0] low_6_r;
  logic        [TOTAL_W-1:0] total;
  ival_t                     corr_sum;
  logic                      saturate;

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
      valid_4_r <= 1'b0;
      valid_5_r <= 1'b0;
      valid_6_r <= 1'b0;
    end else begin
      valid_1_r <= i_start;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
      valid_4_r <= valid_3_r;
      valid_5_r <= valid_4_r;
      valid_6_r <= valid_5_r;
    end
  end

  // Stage 1: subns of t4 - t1, low half of c1 + c2
  // The bodies t2 and t3 carry no subns, so t3 - t2 starts at the ns.
  assign subns_diff = {1'b0, i_t4.subns} - {1'b0, i_t1.subns};
  assign corr_lo = {1'b0, i_c1[HALF_W-1:0]} + {1'b0, i_c2[HALF_W-1:0]};

  always_ff @(posedge i_clk) begin
    subns_1_r <= subns_diff[SUBNS_W-1:0];
    subns_borrow_1_r <= subns_diff[SUBNS_W];
    corr_lo_1_r <= corr_lo[HALF_W-1:0];
    corr_carry_1_r <= corr_lo[HALF_W];
    rel_41_1_r <= i_rel_41;
    rel_32_1_r <= i_rel_32;
  end

  // Stage 2: ns differences, high half of c1 + c2 sign-extended to 34 bits
  assign ns_41   = {1'b0, i_t4.ns} + {1'b1, ~i_t1.ns} + NS_W'(!subns_borrow_1_r);
  assign ns_32   = {1'b0, i_t3_ns} + {1'b1, ~i_t2_ns} + NS_W'(1);
  assign corr_hi = {{2{i_c1[63]}}, i_c1[63:HALF_W]} + {{2{i_c2[63]}}, i_c2[63:HALF_W]} + WIDE_W'(corr_carry_1_r);

  always_ff @(posedge i_clk) begin
    ns_41_2_r   <= ns_41;
    ns_32_2_r   <= ns_32;
    corr_hi_2_r <= corr_hi;
  end

  // Stage 3: fold in the seconds relations
  always_comb begin
    if (rel_41_1_r.ahead) begin
      total_41 = ns_41_2_r + NS_SECOND;
    end else if (rel_41_1_r.behind) begin
      total_41 = ns_41_2_r - NS_SECOND;
    end else begin
      total_41 = ns_41_2_r;
    end
    if (rel_32_1_r.ahead) begin
      total_32 = ns_32_2_r + NS_SECOND;
    end else if (rel_32_1_r.behind) begin
      total_32 = ns_32_2_r - NS_SECOND;
    end else begin
      total_32 = ns_32_2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    total_41_3_r <= total_41;
    total_32_3_r <= total_32;
  end

  // Stage 4: (t4 - t1) - (t3 - t2) in ns, the subns being those of t4 - t1
  always_ff @(posedge i_clk) begin
    turn_ns_4_r <= WIDE_W'(total_41_3_r) - WIDE_W'(total_32_3_r);
  end

  // Stages 5 and 6: less c1 + c2, low half then high half, as a + ~b + 1 in 66 bits
  assign low  = {1'b0, turn_ns_4_r[15:0], subns_1_r} + {1'b0, ~corr_lo_1_r} + 33'd1;
  assign high = {{16{turn_ns_4_r[WIDE_W-1]}}, turn_ns_4_r[WIDE_W-1:16]} + ~corr_hi_2_r + WIDE_W'(low_carry_5_r);

  always_ff @(posedge i_clk) begin
    low_5_r <= low[HALF_W-1:0];
    low_carry_5_r <= low[HALF_W];
    low_6_r <= low_5_r;
    high_6_r <= high;
  end

  // Result: half the total, saturated where it leaves 64 bits. The sum c1 + c2 is shown modulo 2^64.
  assign total = {high_6_r, low_6_r};
  assign corr_sum = {corr_hi_2_r[HALF_W-1:0], corr_lo_1_r};
  assign saturate = total[TOTAL_W-1] != total[TOTAL_W-2];

  assign o_valid = valid_6_r;
  assign o_delay = saturate ? {total[TOTAL_W-1], {63{!total[TOTAL_W-1]}}} : total[TOTAL_W-2:1];
  assign o_corr = corr_sum;

`ifndef SYNTHESIS
  // A start is only taken with the pipeline empty, because the operands are not copied
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_start |-> !(valid_1_r || valid_2_r || valid_3_r || valid_4_r || valid_5_r || valid_6_r));

  a_operands_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || i_clear)
      valid_1_r || valid_2_r || valid_3_r || valid_4_r || valid_5_r |-> $stable(
      {i_t1, i_t4, i_t2_sec, i_t2_ns, i_t3_sec, i_t3_ns, i_c1, i_c2}
  ));

  // The seconds relation is one of three at most
  a_relation :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      valid_1_r |-> $onehot0(rel_41_1_r) && $onehot0(rel_32_1_r));
`endif

endmodule
