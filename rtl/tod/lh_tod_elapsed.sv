// Step-free elapsed count for the matchers' age-out
//
// {count, fraction} adds the rate addend every cycle and nothing else, so steps, sets and the slew never move
// it. The 96-bit add runs in three 32-bit lanes, each one cycle behind the lane below and fed by its
// registered carry, and the count's low lane is delayed once more so the published value is always whole.
// The mark takes the count that the output register is loaded with in the cycle the bus shows a new epoch.
module lh_tod_elapsed
  import lh_pkg::*;
#(
    parameter  int ADDEND_W = 40,
    localparam int FRAC_W   = 32,
    localparam int HALF_W   = ELAPSED_W / 2
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic     [ADDEND_W-1:0] i_addend,
    input  logic                    i_show,
    output elapsed_t                o_elapsed
);

  localparam int ADD_NS_W = ADDEND_W - FRAC_W;

  // Lanes
  logic     [     FRAC_W:0] frac_sum;
  logic     [   FRAC_W-1:0] frac_r;
  logic                     frac_carry_r;
  logic     [ ADD_NS_W-1:0] add_ns_r;
  logic     [     HALF_W:0] low_sum;
  logic     [   HALF_W-1:0] low_r;
  logic                     low_carry_r;
  logic     [   HALF_W-1:0] low_d1_r;
  logic     [   HALF_W-1:0] high_r;
  logic     [ELAPSED_W-1:0] count_whole;

  // Published count and mark
  elapsed_t                 elapsed_r;

  assign frac_sum = {1'b0, frac_r} + {1'b0, i_addend[FRAC_W-1:0]};
  assign low_sum = {1'b0, low_r} + (HALF_W + 1)'(add_ns_r) + (HALF_W + 1)'(frac_carry_r);
  assign count_whole = {high_r, low_d1_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_r       <= '0;
      frac_carry_r <= 1'b0;
      add_ns_r     <= '0;
      low_r        <= '0;
      low_carry_r  <= 1'b0;
      low_d1_r     <= '0;
      high_r       <= '0;
      elapsed_r    <= '0;
    end else begin
      frac_r          <= frac_sum[FRAC_W-1:0];
      frac_carry_r    <= frac_sum[FRAC_W];
      add_ns_r        <= i_addend[ADDEND_W-1:FRAC_W];
      low_r           <= low_sum[HALF_W-1:0];
      low_carry_r     <= low_sum[HALF_W];
      low_d1_r        <= low_r;
      high_r          <= high_r + HALF_W'(low_carry_r);
      elapsed_r.count <= count_whole;
      if (i_show) begin
        elapsed_r.mark       <= count_whole;
        elapsed_r.mark_valid <= 1'b1;
      end
    end
  end

  assign o_elapsed = elapsed_r;

`ifndef SYNTHESIS
  // Cycles since reset, up to the depth of the lanes
  logic [4:0] run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
    end else begin
      run_r <= {run_r[3:0], 1'b1};
    end
  end

  // Every cycle the count moves by the whole ns of the addend four cycles before, or one more for the
  // fraction's carry. The subtract wraps with the count at 2^64.
  a_count_advance :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) run_r[4] |->
      (o_elapsed.count - $past(o_elapsed.count)) == ELAPSED_W'($past(i_addend[ADDEND_W-1:FRAC_W], 4)) ||
      (o_elapsed.count - $past(o_elapsed.count)) == ELAPSED_W'($past(i_addend[ADDEND_W-1:FRAC_W], 4)) + 1'b1);

  // Forward only, except through the wrap at 2^64
  a_count_forward :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      run_r[0] && !(&$past(o_elapsed.count[ELAPSED_W-1-:8]))
      |-> o_elapsed.count >= $past(o_elapsed.count));

  // The mark is the published count of the show cycle, and holds until the next one
  a_mark_taken :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) run_r[0] && $past(i_show) |->
      o_elapsed.mark_valid && o_elapsed.mark == o_elapsed.count);

  a_mark_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) run_r[0] && !$past(i_show) |->
      o_elapsed.mark_valid == $past(o_elapsed.mark_valid) && o_elapsed.mark == $past(o_elapsed.mark));

  a_mark_reset :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !o_elapsed.mark_valid |-> o_elapsed.mark == '0);
`endif

endmodule
