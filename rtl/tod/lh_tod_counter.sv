// Time-of-day accumulator and offset adder
//
// The accumulator adds the cycle's increment with a carry-save split into three lanes: frac, ns and seconds.
// Each lane takes the registered carry of the lane below, so the ns lane runs one cycle and the seconds lane two
// cycles behind the frac lane. The phase offset is added in the same skewed form, with the offset delayed per
// lane to match, and the result lanes are delayed again so that o_time is always a whole, normalized value.
module lh_tod_counter
  import lh_pkg::*;
#(
    parameter int ADDEND_W = 41,
    localparam int SEC_W = 48,
    localparam int NS_W = 32,
    localparam int FRAC_W = 32
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [ADDEND_W-1:0] i_addend,
    input  logic [   SEC_W-1:0] i_off_sec,
    input  logic [    NS_W-1:0] i_off_ns,
    input  logic [ SUBNS_W-1:0] i_off_subns,
    input  logic                i_load,
    input  ts_t                 i_load_time,
    output ts_t                 o_time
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
  logic [     NS_W-1:0] acc_ns_sum;
  logic [NS_DIFF_W-1:0] acc_ns_wrapped;
  logic                 acc_ns_wrap;
  logic [     NS_W-1:0] acc_ns_r;
  logic                 acc_ns_carry_r;
  logic [    SEC_W-1:0] acc_sec_r;

  // Offset delayed per lane
  logic [     NS_W-1:0] off_ns_d1_r;
  logic [    SEC_W-1:0] off_sec_d1_r;
  logic [    SEC_W-1:0] off_sec_d2_r;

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

  // Lane re-alignment
  logic [  SUBNS_W-1:0] pub_subns_d1_r;
  logic [  SUBNS_W-1:0] pub_subns_d2_r;
  logic [     NS_W-1:0] pub_ns_d1_r;

  // Frac lane
  assign frac_sum = {1'b0, frac_r} + {1'b0, i_addend[FRAC_W-1:0]};

  // ns lane, wrapped against 10^9 in parallel with the plain sum
  assign acc_ns_sum = acc_ns_r + NS_W'(add_ns_r) + NS_W'(frac_carry_r);
  assign acc_ns_wrapped = NS_DIFF_W'(acc_ns_r) + NS_DIFF_W'(add_ns_r) + NS_DIFF_W'(frac_carry_r) -
      NS_PER_SEC_WIDE;
  assign acc_ns_wrap = !acc_ns_wrapped[NS_DIFF_W-1];

  // Offset adder, subns lane
  assign pub_subns_sum = {1'b0, frac_r[FRAC_W-1-:SUBNS_W]} + {1'b0, i_off_subns};

  // Offset adder, ns lane
  assign pub_ns_sum = acc_ns_r + off_ns_d1_r + NS_W'(pub_subns_carry_r);
  assign pub_ns_wrapped = NS_DIFF_W'(acc_ns_r) + NS_DIFF_W'(off_ns_d1_r) +
      NS_DIFF_W'(pub_subns_carry_r) - NS_PER_SEC_WIDE;
  assign pub_ns_wrap = !pub_ns_wrapped[NS_DIFF_W-1];

  // A set loads every lane as if the time had stood at the set value for the last three cycles, and clears
  // the offset with its delayed copies. No half-carried value can then reach o_time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_r            <= '0;
      frac_carry_r      <= 1'b0;
      add_ns_r          <= '0;
      acc_ns_r          <= '0;
      acc_ns_carry_r    <= 1'b0;
      acc_sec_r         <= '0;
      off_ns_d1_r       <= '0;
      off_sec_d1_r      <= '0;
      off_sec_d2_r      <= '0;
      pub_subns_r       <= '0;
      pub_subns_carry_r <= 1'b0;
      pub_ns_r          <= '0;
      pub_ns_carry_r    <= 1'b0;
      pub_sec_r         <= '0;
      pub_subns_d1_r    <= '0;
      pub_subns_d2_r    <= '0;
      pub_ns_d1_r       <= '0;
    end else begin
      pub_sec_r      <= acc_sec_r + off_sec_d2_r + SEC_W'(pub_ns_carry_r);
      pub_subns_d2_r <= pub_subns_d1_r;
      pub_ns_d1_r    <= pub_ns_r;
      if (i_load) begin
        frac_r            <= {i_load_time.subns, {(FRAC_W - SUBNS_W) {1'b0}}};
        frac_carry_r      <= 1'b0;
        add_ns_r          <= '0;
        acc_ns_r          <= i_load_time.ns;
        acc_ns_carry_r    <= 1'b0;
        acc_sec_r         <= i_load_time.sec;
        off_ns_d1_r       <= '0;
        off_sec_d1_r      <= '0;
        off_sec_d2_r      <= '0;
        pub_subns_r       <= i_load_time.subns;
        pub_subns_carry_r <= 1'b0;
        pub_ns_r          <= i_load_time.ns;
        pub_ns_carry_r    <= 1'b0;
        pub_subns_d1_r    <= i_load_time.subns;
      end else begin
        frac_r            <= frac_sum[FRAC_W-1:0];
        frac_carry_r      <= frac_sum[FRAC_W];
        add_ns_r          <= i_addend[ADDEND_W-1:FRAC_W];
        acc_ns_r          <= acc_ns_wrap ? acc_ns_wrapped[NS_W-1:0] : acc_ns_sum;
        acc_ns_carry_r    <= acc_ns_wrap;
        acc_sec_r         <= acc_sec_r + SEC_W'(acc_ns_carry_r);
        off_ns_d1_r       <= i_off_ns;
        off_sec_d1_r      <= i_off_sec;
        off_sec_d2_r      <= off_sec_d1_r;
        pub_subns_r       <= pub_subns_sum[SUBNS_W-1:0];
        pub_subns_carry_r <= pub_subns_sum[SUBNS_W];
        pub_ns_r          <= pub_ns_wrap ? pub_ns_wrapped[NS_W-1:0] : pub_ns_sum;
        pub_ns_carry_r    <= pub_ns_wrap;
        pub_subns_d1_r    <= pub_subns_r;
      end
    end
  end

  assign o_time = {pub_sec_r, pub_ns_d1_r, pub_subns_d2_r};

`ifndef SYNTHESIS
  // Lanes stay normalized
  a_acc_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_ns_r < NS_PER_SEC);

  a_pub_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pub_ns_r < NS_PER_SEC && pub_ns_d1_r < NS_PER_SEC);

  a_off_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) off_ns_d1_r < NS_PER_SEC);
`endif

endmodule
