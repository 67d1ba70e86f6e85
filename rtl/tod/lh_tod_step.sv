// Phase offset register, step and set commands
//
// A step or set is taken one at a time through capture, check and apply. The check stage forms the new
// offset and the test of the stepped time against zero as half sums, each with its carries and wrap
// conditions registered, and the apply cycle finishes both with muxes and short increments. Because a
// command arriving before the previous one shows on the bus would be checked against a stale time,
// commands are refused for BUSY_CYCLES cycles after one is captured. The servo's steps take the same path
// and lose to a register step or set in the same cycle. Their refusals and applications are reported on
// pulses of their own, and refused register addend writes are counted here with the other refusals.
module lh_tod_step
  import lh_pkg::*;
#(
    localparam int SEC_W = 48,
    localparam int NS_W  = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_step_wr,
    input  logic signed [  SEC_W-1:0] i_step_sec,
    input  logic        [   NS_W-1:0] i_step_ns,
    input  logic        [SUBNS_W-1:0] i_step_subns,
    input  logic                      i_set_wr,
    input  ts_t                       i_set_time,
    input  logic                      i_srv_step_wr,
    input  logic signed [  SEC_W-1:0] i_srv_step_sec,
    input  logic        [   NS_W-1:0] i_srv_step_ns,
    input  logic        [SUBNS_W-1:0] i_srv_step_subns,
    input  logic                      i_addend_refused,
    input  ts_t                       i_bus_time,
    output logic        [  SEC_W-1:0] o_off_sec,
    output logic        [   NS_W-1:0] o_off_ns,
    output logic        [SUBNS_W-1:0] o_off_subns,
    output logic                      o_apply_step,
    output logic                      o_apply_set,
    output ts_t                       o_set_time,
    output logic        [  CNT_W-1:0] o_cnt_step,
    output logic        [  CNT_W-1:0] o_cnt_set,
    output logic        [  CNT_W-1:0] o_cnt_refused,
    output logic                      o_evt_refused,
    output logic                      o_evt_servo_taken,
    output logic                      o_evt_servo_refused
);

  // Cycles from a taken command to the first bus cycle that shows it, less one
  localparam int BUSY_CYCLES = 6;
  localparam int BUSY_W = $clog2(BUSY_CYCLES + 1);
  // Seconds are added in two halves
  localparam int HALF_W = SEC_W / 2;
  // ns sums less 10^9, with a sign bit
  localparam int NS_OVER_W = NS_W + 2;
  localparam logic [NS_OVER_W-1:0] NS_PER_SEC_WIDE = NS_OVER_W'(NS_PER_SEC);
  // Upper seconds of the check: bus seconds are unsigned, the step is signed
  localparam int REF_HI_W = HALF_W + 2;

  // Up to two register commands, the addend write, the servo step and one check at once
  localparam int REFUSED_W = 3;
  // The refusal counter adds a cycle's refusals to a low part wide enough for any sum of them
  localparam int TOTAL_W = REFUSED_W + 1;
  localparam int CNT_LO_W = TOTAL_W;
  localparam int CNT_HI_W = CNT_W - CNT_LO_W;

  // Capture stage
  logic                        busy;
  logic                        reg_cmd;
  logic                        accept;
  logic        [REFUSED_W-1:0] refused_busy;
  logic                        refused_srv_busy;
  logic        [   BUSY_W-1:0] busy_cnt_r;
  logic                        cap_valid_r;
  logic                        cap_set_r;
  logic                        cap_srv_r;
  logic        [    SEC_W-1:0] cap_sec_r;
  logic        [     NS_W-1:0] cap_ns_r;
  logic        [  SUBNS_W-1:0] cap_subns_r;
  ts_t                         ref_r;

  // Check stage, new offset
  logic        [    SUBNS_W:0] off_subns_sum;
  logic        [     NS_W-1:0] off_ns_sum;
  logic        [NS_OVER_W-1:0] off_ns_over;
  logic        [     HALF_W:0] off_sec_lo_sum;
  logic        [   HALF_W-1:0] off_sec_hi_sum;

  // Check stage, stepped bus time against zero
  logic        [    SUBNS_W:0] ref_subns_sum;
  logic        [NS_OVER_W-1:0] ref_ns_over;
  logic        [     HALF_W:0] ref_sec_lo_sum;
  logic signed [ REF_HI_W-1:0] ref_sec_hi_sum;

  // Check registers
  logic                        chk_valid_r;
  logic                        chk_set_r;
  logic                        chk_srv_r;
  logic                        chk_ns_bad_r;
  logic        [  SUBNS_W-1:0] chk_subns_r;
  logic                        chk_subns_carry_r;
  logic        [     NS_W-1:0] chk_ns_sum_r;
  logic        [     NS_W-1:0] chk_ns_over_r;
  logic        [          1:0] chk_ns_wrap_r;
  logic        [   HALF_W-1:0] chk_sec_lo_r;
  logic                        chk_sec_lo_carry_r;
  logic                        chk_sec_lo_ones_r;
  logic        [   HALF_W-1:0] chk_sec_hi_r;
  logic                        chk_ref_subns_carry_r;
  logic        [          1:0] chk_ref_wrap_r;
  logic                        chk_ref_lo_carry_r;
  logic                        chk_ref_lo_ones_r;
  logic        [          1:0] chk_ref_negative_r;

  // Apply stage
  logic                        ref_wrap;
  logic                        ref_sec_carry;
  logic                        ref_negative;
  logic                        chk_refuse;
  logic                        refused_chk;
  logic                        off_wrap;
  logic                        off_sec_hi_carry;
  logic        [     NS_W-1:0] new_ns;
  logic        [    SEC_W-1:0] new_sec;
  logic        [REFUSED_W-1:0] refused_reg;
  logic        [REFUSED_W-1:0] refused_srv;
  logic        [    SEC_W-1:0] off_sec_r;
  logic        [     NS_W-1:0] off_ns_r;
  logic        [  SUBNS_W-1:0] off_subns_r;
  logic        [    CNT_W-1:0] cnt_step_r;
  logic        [    CNT_W-1:0] cnt_set_r;
  logic        [    CNT_W-1:0] cnt_refused_r;
  logic                        evt_refused_r;
  logic                        evt_servo_taken_r;
  logic                        evt_servo_refused_r;

  // Refusal count
  logic        [  TOTAL_W-1:0] refused_total;
  logic        [   CNT_LO_W:0] cnt_refused_lo_sum;
  logic        [ CNT_HI_W-1:0] cnt_refused_hi_up;

  // Capture
  assign busy = busy_cnt_r != '0;
  assign reg_cmd = i_step_wr || i_set_wr;
  assign accept = (reg_cmd || i_srv_step_wr) && !busy;

  // A step that meets a set in the same cycle loses, a servo step loses to either, and every command
  // loses while busy
  always_comb begin
    if (busy) begin
      refused_busy = REFUSED_W'(i_step_wr) + REFUSED_W'(i_set_wr);
      refused_srv_busy = i_srv_step_wr;
    end else begin
      refused_busy = REFUSED_W'(i_step_wr && i_set_wr);
      refused_srv_busy = i_srv_step_wr && reg_cmd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_cnt_r  <= '0;
      cap_valid_r <= 1'b0;
      cap_set_r   <= 1'b0;
      cap_srv_r   <= 1'b0;
      cap_sec_r   <= '0;
      cap_ns_r    <= '0;
      cap_subns_r <= '0;
      ref_r       <= '0;
    end else begin
      if (accept) begin
        busy_cnt_r <= BUSY_W'(BUSY_CYCLES);
      end else if (busy) begin
        busy_cnt_r <= busy_cnt_r - 1'b1;
      end
      cap_valid_r <= accept;
      if (accept) begin
        cap_set_r <= i_set_wr;
        cap_srv_r <= !reg_cmd;
        if (i_set_wr) begin
          cap_sec_r   <= i_set_time.sec;
          cap_ns_r    <= i_set_time.ns;
          cap_subns_r <= i_set_time.subns;
        end else if (i_step_wr) begin
          cap_sec_r   <= i_step_sec;
          cap_ns_r    <= i_step_ns;
          cap_subns_r <= i_step_subns;
        end else begin
          cap_sec_r   <= i_srv_step_sec;
          cap_ns_r    <= i_srv_step_ns;
          cap_subns_r <= i_srv_step_subns;
        end
        ref_r <= i_bus_time;
      end
    end
  end

  // New offset, in parts: the ns sum with and without 10^9 taken off, and the seconds in halves
  assign off_subns_sum = {1'b0, off_subns_r} + {1'b0, cap_subns_r};
  assign off_ns_sum = off_ns_r + cap_ns_r;
  assign off_ns_over = NS_OVER_W'(off_ns_r) + NS_OVER_W'(cap_ns_r) - NS_PER_SEC_WIDE;
  assign off_sec_lo_sum = {1'b0, off_sec_r[HALF_W-1:0]} + {1'b0, cap_sec_r[HALF_W-1:0]};
  assign off_sec_hi_sum = off_sec_r[SEC_W-1:HALF_W] + cap_sec_r[SEC_W-1:HALF_W];

  // Bus time of the command cycle plus the step, in the same parts
  assign ref_subns_sum = {1'b0, ref_r.subns} + {1'b0, cap_subns_r};
  assign ref_ns_over = NS_OVER_W'(ref_r.ns) + NS_OVER_W'(cap_ns_r) - NS_PER_SEC_WIDE;
  assign ref_sec_lo_sum = {1'b0, ref_r.sec[HALF_W-1:0]} + {1'b0, cap_sec_r[HALF_W-1:0]};
  assign ref_sec_hi_sum = {2'b00, ref_r.sec[SEC_W-1:HALF_W]} +
      {{2{cap_sec_r[SEC_W-1]}}, cap_sec_r[SEC_W-1:HALF_W]};

  // The wrap flags hold for a carry in of 0 (bit 0) and of 1 (bit 1), and the negative flags for an upper
  // sum as it is (bit 0) and plus one (bit 1).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
      chk_set_r   <= 1'b0;
      chk_srv_r   <= 1'b0;
    end else begin
      chk_valid_r <= cap_valid_r;
      if (cap_valid_r) begin
        chk_set_r <= cap_set_r;
        chk_srv_r <= cap_srv_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_valid_r) begin
      chk_ns_bad_r          <= cap_ns_r >= NS_PER_SEC;
      chk_subns_r           <= off_subns_sum[SUBNS_W-1:0];
      chk_subns_carry_r     <= off_subns_sum[SUBNS_W];
      chk_ns_sum_r          <= off_ns_sum;
      chk_ns_over_r         <= off_ns_over[NS_W-1:0];
      chk_ns_wrap_r[0]      <= !off_ns_over[NS_OVER_W-1];
      chk_ns_wrap_r[1]      <= !off_ns_over[NS_OVER_W-1] || (off_ns_over == '1);
      chk_sec_lo_r          <= off_sec_lo_sum[HALF_W-1:0];
      chk_sec_lo_carry_r    <= off_sec_lo_sum[HALF_W];
      chk_sec_lo_ones_r     <= off_sec_lo_sum[HALF_W-1:0] == '1;
      chk_sec_hi_r          <= off_sec_hi_sum;
      chk_ref_subns_carry_r <= ref_subns_sum[SUBNS_W];
      chk_ref_wrap_r[0]     <= !ref_ns_over[NS_OVER_W-1];
      chk_ref_wrap_r[1]     <= !ref_ns_over[NS_OVER_W-1] || (ref_ns_over == '1);
      chk_ref_lo_carry_r    <= ref_sec_lo_sum[HALF_W];
      chk_ref_lo_ones_r     <= ref_sec_lo_sum[HALF_W-1:0] == '1;
      chk_ref_negative_r[0] <= ref_sec_hi_sum[REF_HI_W-1];
      chk_ref_negative_r[1] <= ref_sec_hi_sum[REF_HI_W-1] && (ref_sec_hi_sum != '1);
    end
  end

  // Refusal: invalid ns, or a step that takes the bus time of its cycle below zero
  assign ref_wrap = chk_ref_wrap_r[chk_ref_subns_carry_r];
  assign ref_sec_carry = chk_ref_lo_carry_r || (ref_wrap && chk_ref_lo_ones_r);
  assign ref_negative = chk_ref_negative_r[ref_sec_carry];
  assign chk_refuse = chk_ns_bad_r || (!chk_set_r && ref_negative);

  // New offset, normalized
  assign off_wrap = chk_ns_wrap_r[chk_subns_carry_r];
  assign new_ns = (off_wrap ? chk_ns_over_r : chk_ns_sum_r) + NS_W'(chk_subns_carry_r);
  assign off_sec_hi_carry = off_wrap && chk_sec_lo_ones_r;
  assign new_sec[HALF_W-1:0] = chk_sec_lo_r + HALF_W'(off_wrap);
  assign new_sec[SEC_W-1:HALF_W] = chk_sec_hi_r + HALF_W'({
    chk_sec_lo_carry_r && off_sec_hi_carry, chk_sec_lo_carry_r ^ off_sec_hi_carry
  });

  // Apply
  assign o_apply_step = chk_valid_r && !chk_set_r && !chk_refuse;
  assign o_apply_set = chk_valid_r && chk_set_r && !chk_ns_bad_r;
  assign refused_chk = chk_valid_r && chk_refuse;
  assign refused_reg = refused_busy + REFUSED_W'(i_addend_refused) + REFUSED_W'(refused_chk && !chk_srv_r);
  assign refused_srv = REFUSED_W'(refused_srv_busy) + REFUSED_W'(refused_chk && chk_srv_r);

  // The refusals arrive late in the cycle, so only the low part of the counter adds them, and its carry
  // picks the upper part or the upper part plus one, formed from the register alone.
  assign refused_total = TOTAL_W'(refused_reg) + TOTAL_W'(refused_srv);
  assign cnt_refused_lo_sum = {1'b0, cnt_refused_r[CNT_LO_W-1:0]} + (CNT_LO_W + 1)'(refused_total);
  assign cnt_refused_hi_up = cnt_refused_r[CNT_W-1:CNT_LO_W] + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_sec_r           <= '0;
      off_ns_r            <= '0;
      off_subns_r         <= '0;
      cnt_step_r          <= '0;
      cnt_set_r           <= '0;
      cnt_refused_r       <= '0;
      evt_refused_r       <= 1'b0;
      evt_servo_taken_r   <= 1'b0;
      evt_servo_refused_r <= 1'b0;
    end else begin
      if (o_apply_step) begin
        off_sec_r   <= new_sec;
        off_ns_r    <= new_ns;
        off_subns_r <= chk_subns_r;
      end else if (o_apply_set) begin
        off_sec_r   <= '0;
        off_ns_r    <= '0;
        off_subns_r <= '0;
      end
      if (o_apply_step) begin
        cnt_step_r <= cnt_step_r + 1'b1;
      end
      if (o_apply_set) begin
        cnt_set_r <= cnt_set_r + 1'b1;
      end
      if (refused_total != '0) begin
        cnt_refused_r[CNT_W-1:CNT_LO_W] <= cnt_refused_lo_sum[CNT_LO_W] ? cnt_refused_hi_up :
            cnt_refused_r[CNT_W-1:CNT_LO_W];
        cnt_refused_r[CNT_LO_W-1:0] <= cnt_refused_lo_sum[CNT_LO_W-1:0];
      end
      evt_refused_r <= refused_reg != '0;
      evt_servo_taken_r <= o_apply_step && chk_srv_r;
      evt_servo_refused_r <= refused_srv != '0;
    end
  end

  // The captured command stays in place until the next is taken, which busy holds off past the load
  assign o_off_sec = off_sec_r;
  assign o_off_ns = off_ns_r;
  assign o_off_subns = off_subns_r;
  assign o_set_time = {cap_sec_r, cap_ns_r, cap_subns_r};
  assign o_cnt_step = cnt_step_r;
  assign o_cnt_set = cnt_set_r;
  assign o_cnt_refused = cnt_refused_r;
  assign o_evt_refused = evt_refused_r;
  assign o_evt_servo_taken = evt_servo_taken_r;
  assign o_evt_servo_refused = evt_servo_refused_r;

`ifndef SYNTHESIS
  // Offset stays normalized
  a_off_ns_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) off_ns_r < NS_PER_SEC);

  // One command in the pipeline at a time
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(cap_valid_r && chk_valid_r));

  // A servo step never displaces a register command, and its pulse comes with the count
  a_servo_yields :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) reg_cmd && !busy |=> !cap_srv_r);
  a_servo_taken_counted :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) evt_servo_taken_r |-> $past(
      o_apply_step
  ) && cnt_step_r == $past(
      cnt_step_r
  ) + 1'b1);

  // A set applies only with a valid ns field
  a_set_ns_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_apply_set |-> cap_ns_r < NS_PER_SEC);

  // Plain sums for the checks below
  function automatic logic [SEC_W+NS_W+SUBNS_W-1:0] plain_offset(
      input logic [SEC_W-1:0] base_sec, input logic [NS_W-1:0] base_ns,
      input logic [SUBNS_W-1:0] base_subns, input logic [SEC_W-1:0] add_sec,
      input logic [NS_W-1:0] add_ns, input logic [SUBNS_W-1:0] add_subns);
    logic [SUBNS_W:0] subns_total;
    logic [NS_OVER_W-1:0] ns_total;
    logic wrap;
    subns_total = {1'b0, base_subns} + {1'b0, add_subns};
    ns_total = NS_OVER_W'(base_ns) + NS_OVER_W'(add_ns) + NS_OVER_W'(subns_total[SUBNS_W]);
    wrap = ns_total >= NS_PER_SEC_WIDE;
    return {
      base_sec + add_sec + SEC_W'(wrap),
      wrap ? NS_W'(ns_total - NS_PER_SEC_WIDE) : NS_W'(ns_total),
      subns_total[SUBNS_W-1:0]
    };
  endfunction

  function automatic logic plain_negative(input ts_t base, input logic [SEC_W-1:0] add_sec,
                                          input logic [NS_W-1:0] add_ns,
                                          input logic [SUBNS_W-1:0] add_subns);
    logic [SUBNS_W:0] subns_total;
    logic [NS_OVER_W-1:0] ns_total;
    logic signed [SEC_W+1:0] sec_total;
    subns_total = {1'b0, base.subns} + {1'b0, add_subns};
    ns_total = NS_OVER_W'(base.ns) + NS_OVER_W'(add_ns) + NS_OVER_W'(subns_total[SUBNS_W]);
    sec_total = $signed({2'b00, base.sec}) + (SEC_W + 2)'($signed(add_sec)) +
        (SEC_W + 2)'(ns_total >= NS_PER_SEC_WIDE);
    return sec_total < 0;
  endfunction

  // The split sums agree with plain ones
  a_new_offset :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_apply_step |-> {
    new_sec, new_ns, chk_subns_r
  } == plain_offset(
      off_sec_r, off_ns_r, off_subns_r, cap_sec_r, cap_ns_r, cap_subns_r
  ));
  a_refuse_sign :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) chk_valid_r && !chk_set_r && !chk_ns_bad_r
      |-> ref_negative == plain_negative(
      ref_r, cap_sec_r, cap_ns_r, cap_subns_r
  ));
`endif

endmodule
