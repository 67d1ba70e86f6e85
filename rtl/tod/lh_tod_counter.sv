// Time-of-day accumulator and offset adder
//
// The accumulator adds the cycle's increment with a carry-save split into three lanes: frac, ns and seconds.
// Each lane takes the registered carry of the lane below, so the ns lane runs one cycle and the seconds lane two
// cycles behind the frac lane. The phase offset is added in the same skewed form, with the offset delayed per
// lane to match, and the result lanes are delayed again so that o_time is always a whole, normalized value.
// The seconds are added in halves: the counter plus offset is kept one cycle ahead with its low carry in a
// register, and the published seconds only add the ns carry to that.
module lh_tod_counter
  import lh_pkg::*;
#(
    parameter int ADDEND_W = 41,
    localparam int SEC_W = 48,
    localparam int NS_W = 32,
    localparam int FRAC_W = 32,
    localparam int HALF_W = SEC_W / 2
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [ADDEND_W-1:0] i_addend,
    input  logic [   SEC_W-1:0] i_off_sec,
    input  logic [    NS_W-1:0] i_off_ns,
    input  logic [ SUBNS_W-1:0] i_off_subns,
    input  logic                i_load,
    input  ts_t                 i_load_time,
    output ts_t                 o_time,
    output logic [  HALF_W-1:0] o_sec_hi_up,
    output logic [  HALF_W-1:0] o_sec_hi_down
);

  localparam int ADD_NS_W = ADDEND_W - FRAC_W;
  // ns sums minus 10^9, with a sign bit
  localparam int NS_DIFF_W = NS_W + 2;
  localparam logic [NS_DIFF_W-1:0] NS_PER_SEC_WIDE = NS_DIFF_W'(NS_PER_SEC);

  // Accumulator lanes
  logic [     FRAC_W:0] frac_sum;
  logic [   FRAC_W-1:0] frac_r;
  logic                 frac_carry_r;
  logic [ ADD_NS_W-1:0] add_ns_r;
  logic [NS_DIFF_W-1:0] add_ns_less_r;
  logic [     NS_W-1:0] acc_ns_sum;
  logic [NS_DIFF_W-1:0] acc_ns_wrapped;
  logic                 acc_ns_wrap;
  logic [     NS_W-1:0] acc_ns_r;
  logic                 acc_ns_carry_r;
  logic [    SEC_W-1:0] acc_sec_r;
  logic                 acc_sec_lo_ones;

  // Offset delayed per lane
  logic [     NS_W-1:0] off_ns_d1_r;
  logic [NS_DIFF_W-1:0] off_ns_less_d1_r;
  logic [    SEC_W-1:0] off_sec_d1_r;

  // Counter plus offset seconds, in halves
  logic [     HALF_W:0] sum_sec_lo;
  logic [   HALF_W-1:0] sum_sec_lo_r;
  logic                 sum_sec_carry_r;
  logic [   HALF_W-1:0] sum_sec_hi_r;
  logic                 pub_sec_lo_carry;
  logic [          1:0] pub_sec_hi_add;

  // Offset adder lanes
  logic [    SUBNS_W:0] pub_subns_sum;
  logic [  SUBNS_W-1:0] pub_subns_r;
  logic                 pub_subns_carry_r;
  logic [     NS_W-1:0] pub_ns_sum;
  logic [NS_DIFF_W-1:0] pub_ns_wrapped;
  logic                 pub_ns_wrap;
  logic [     NS_W-1:0] pub_ns_r;
  logic                 pub_ns_carry_r;
  logic [    SEC_W-1:0] pub_sec_r;
  logic [   HALF_W-1:0] pub_sec_hi_up_r;
  logic [   HALF_W-1:0] pub_sec_hi_down_r;

  // Lane re-alignment
  logic [  SUBNS_W-1:0] pub_subns_d1_r;
  logic [  SUBNS_W-1:0] pub_subns_d2_r;
  logic [     NS_W-1:0] pub_ns_d1_r;

  // Frac lane
  assign frac_sum = {1'b0, frac_r} + {1'b0, i_addend[FRAC_W-1:0]};

  // ns lane, wrapped against 10^9 in parallel with the plain sum. The addend and the offset come with 10^9
  // already taken off in a register of their own, so the wrapped sum is one add like the plain one.
  assign acc_ns_sum = acc_ns_r + NS_W'(add_ns_r) + NS_W'(frac_carry_r);
  assign acc_ns_wrapped = NS_DIFF_W'(acc_ns_r) + add_ns_less_r + NS_DIFF_W'(frac_carry_r);
  assign acc_ns_wrap = !acc_ns_wrapped[NS_DIFF_W-1];

  // Offset adder, subns lane
  assign pub_subns_sum = {1'b0, frac_r[FRAC_W-1-:SUBNS_W]} + {1'b0, i_off_subns};

  // Offset adder, ns lane
  assign pub_ns_sum = acc_ns_r + off_ns_d1_r + NS_W'(pub_subns_carry_r);
  assign pub_ns_wrapped = NS_DIFF_W'(acc_ns_r) + off_ns_less_d1_r + NS_DIFF_W'(pub_subns_carry_r);
  assign pub_ns_wrap = !pub_ns_wrapped[NS_DIFF_W-1];

  // Seconds lane. sum_sec holds acc_sec_r plus the offset as delayed for that lane, with the carry out of
  // the low half kept apart, so no add here spans more than half the seconds.
  assign acc_sec_lo_ones = acc_sec_r[HALF_W-1:0] == '1;
  assign sum_sec_lo = {1'b0, acc_sec_r[HALF_W-1:0]} + {1'b0, off_sec_d1_r[HALF_W-1:0]} +
      (HALF_W + 1)'(acc_ns_carry_r);
  assign pub_sec_lo_carry = pub_ns_carry_r && (sum_sec_lo_r == '1);
  assign pub_sec_hi_add = {sum_sec_carry_r && pub_sec_lo_carry, sum_sec_carry_r ^ pub_sec_lo_carry};

  // A set loads every lane as if the time had stood at the set value for the last three cycles, and clears
  // the offset with its delayed copies. No half-carried value can then reach o_time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_r            <= '0;
      frac_carry_r      <= 1'b0;
      add_ns_r          <= '0;
      add_ns_less_r     <= -NS_PER_SEC_WIDE;
      acc_ns_r          <= '0;
      acc_ns_carry_r    <= 1'b0;
      acc_sec_r         <= '0;
      off_ns_d1_r       <= '0;
      off_ns_less_d1_r  <= -NS_PER_SEC_WIDE;
      off_sec_d1_r      <= '0;
      sum_sec_lo_r      <= '0;
      sum_sec_carry_r   <= 1'b0;
      sum_sec_hi_r      <= '0;
      pub_subns_r       <= '0;
      pub_subns_carry_r <= 1'b0;
      pub_ns_r          <= '0;
      pub_ns_carry_r    <= 1'b0;
      pub_sec_r         <= '0;
      pub_sec_hi_up_r   <= HALF_W'(1);
      pub_sec_hi_down_r <= '1;
      pub_subns_d1_r    <= '0;
      pub_subns_d2_r    <= '0;
      pub_ns_d1_r       <= '0;
    end else begin
      pub_sec_r[HALF_W-1:0] <= sum_sec_lo_r + HALF_W'(pub_ns_carry_r);
      pub_sec_r[SEC_W-1:HALF_W] <= sum_sec_hi_r + HALF_W'(pub_sec_hi_add);
      pub_sec_hi_up_r <= sum_sec_hi_r + HALF_W'(pub_sec_hi_add) + HALF_W'(1);
      pub_sec_hi_down_r <= sum_sec_hi_r + HALF_W'(pub_sec_hi_add) - HALF_W'(1);
      pub_subns_d2_r <= pub_subns_d1_r;
      pub_ns_d1_r    <= pub_ns_r;
      if (i_load) begin
        frac_r            <= {i_load_time.subns, {(FRAC_W - SUBNS_W) {1'b0}}};
        frac_carry_r      <= 1'b0;
        add_ns_r          <= '0;
        add_ns_less_r     <= -NS_PER_SEC_WIDE;
        acc_ns_r          <= i_load_time.ns;
        acc_ns_carry_r    <= 1'b0;
        acc_sec_r         <= i_load_time.sec;
        off_ns_d1_r       <= '0;
        off_ns_less_d1_r  <= -NS_PER_SEC_WIDE;
        off_sec_d1_r      <= '0;
        sum_sec_lo_r      <= i_load_time.sec[HALF_W-1:0];
        sum_sec_carry_r   <= 1'b0;
        sum_sec_hi_r      <= i_load_time.sec[SEC_W-1:HALF_W];
        pub_subns_r       <= i_load_time.subns;
        pub_subns_carry_r <= 1'b0;
        pub_ns_r          <= i_load_time.ns;
        pub_ns_carry_r    <= 1'b0;
        pub_subns_d1_r    <= i_load_time.subns;
      end else begin
        frac_r <= frac_sum[FRAC_W-1:0];
        frac_carry_r <= frac_sum[FRAC_W];
        add_ns_r <= i_addend[ADDEND_W-1:FRAC_W];
        add_ns_less_r <= NS_DIFF_W'(i_addend[ADDEND_W-1:FRAC_W]) - NS_PER_SEC_WIDE;
        acc_ns_r <= acc_ns_wrap ? acc_ns_wrapped[NS_W-1:0] : acc_ns_sum;
        acc_ns_carry_r <= acc_ns_wrap;
        acc_sec_r[HALF_W-1:0] <= acc_sec_r[HALF_W-1:0] + HALF_W'(acc_ns_carry_r);
        acc_sec_r[SEC_W-1:HALF_W] <= acc_sec_r[SEC_W-1:HALF_W] +
            HALF_W'(acc_ns_carry_r && acc_sec_lo_ones);
        off_ns_d1_r <= i_off_ns;
        off_ns_less_d1_r <= NS_DIFF_W'(i_off_ns) - NS_PER_SEC_WIDE;
        off_sec_d1_r <= i_off_sec;
        sum_sec_lo_r <= sum_sec_lo[HALF_W-1:0];
        sum_sec_carry_r <= sum_sec_lo[HALF_W];
        sum_sec_hi_r <= acc_sec_r[SEC_W-1:HALF_W] + off_sec_d1_r[SEC_W-1:HALF_W];
        pub_subns_r <= pub_subns_sum[SUBNS_W-1:0];
        pub_subns_carry_r <= pub_subns_sum[SUBNS_W];
        pub_ns_r <= pub_ns_wrap ? pub_ns_wrapped[NS_W-1:0] : pub_ns_sum;
        pub_ns_carry_r <= pub_ns_wrap;
        pub_subns_d1_r <= pub_subns_r;
      end
    end
  end

  assign o_time = {pub_sec_r, pub_ns_d1_r, pub_subns_d2_r};
  assign o_sec_hi_up = pub_sec_hi_up_r;
  assign o_sec_hi_down = pub_sec_hi_down_r;

`ifndef SYNTHESIS
  // Lanes stay normalized
  a_acc_ns_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) acc_ns_r < NS_PER_SEC);

  a_pub_ns_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) pub_ns_r < NS_PER_SEC && pub_ns_d1_r < NS_PER_SEC);

  a_off_ns_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) off_ns_d1_r < NS_PER_SEC);

  // The copies with 10^9 taken off follow the registers they stand for
  a_less_copies :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      add_ns_less_r == NS_DIFF_W'(add_ns_r) - NS_PER_SEC_WIDE &&
      off_ns_less_d1_r == NS_DIFF_W'(off_ns_d1_r) - NS_PER_SEC_WIDE);
`endif

endmodule
