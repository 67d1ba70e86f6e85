// Phase offset register, step and set commands
//
// A step or set is taken one at a time through a three-stage pipeline: capture, check, apply. The check stage
// works out the new offset and whether the stepped time would fall below zero, against the bus time of the
// command's cycle. Because a command arriving before the previous one shows on the bus would be checked against
// a stale time, commands are refused for BUSY_CYCLES cycles after one is captured.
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
    output logic                      o_evt_refused
);

  // Cycles from a taken command to the first bus cycle that shows it, less one
  localparam int BUSY_CYCLES = 6;
  localparam int BUSY_W = $clog2(BUSY_CYCLES + 1);
  // Seconds sums of the check carry a sign and one bit of headroom
  localparam int CHK_SEC_W = SEC_W + 2;

  // Capture stage
  logic                        busy;
  logic                        accept;
  logic        [          1:0] refused_busy;
  logic        [   BUSY_W-1:0] busy_cnt_r;
  logic                        cap_valid_r;
  logic                        cap_set_r;
  logic signed [    SEC_W-1:0] cap_sec_r;
  logic        [     NS_W-1:0] cap_ns_r;
  logic        [  SUBNS_W-1:0] cap_subns_r;
  ts_t                         ref_r;

  // Check stage
  logic        [    SUBNS_W:0] ref_subns_sum;
  logic        [       NS_W:0] ref_ns_sum;
  logic                        ref_wrap;
  logic signed [CHK_SEC_W-1:0] ref_sec_sum;
  logic signed [CHK_SEC_W-1:0] ref_sec_sum_inc;
  logic                        ref_negative;
  logic                        ns_bad;
  logic        [    SUBNS_W:0] off_subns_sum;
  logic        [     NS_W-1:0] off_ns_sum;
  logic        [     NS_W+1:0] off_ns_wrapped;
  logic                        off_wrap;
  logic        [    SEC_W-1:0] off_sec_sum;
  logic        [    SEC_W-1:0] off_sec_sum_inc;
  logic                        chk_refuse_nxt;
  logic                        chk_valid_r;
  logic                        chk_set_r;
  logic                        chk_refuse_r;
  logic        [    SEC_W-1:0] chk_sec_r;
  logic        [     NS_W-1:0] chk_ns_r;
  logic        [  SUBNS_W-1:0] chk_subns_r;

  // Apply stage
  logic                        refused_chk;
  logic        [    SEC_W-1:0] off_sec_r;
  logic        [     NS_W-1:0] off_ns_r;
  logic        [  SUBNS_W-1:0] off_subns_r;
  logic        [    CNT_W-1:0] cnt_step_r;
  logic        [    CNT_W-1:0] cnt_set_r;
  logic        [    CNT_W-1:0] cnt_refused_r;
  logic                        evt_refused_r;

  // Capture
  assign busy   = busy_cnt_r != '0;
  assign accept = (i_step_wr || i_set_wr) && !busy;

  // A step that meets a set in the same cycle loses, as does every command while busy
  always_comb begin
    if (busy) begin
      refused_busy = {1'b0, i_step_wr} + {1'b0, i_set_wr};
    end else begin
      refused_busy = {1'b0, i_step_wr && i_set_wr};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_cnt_r  <= '0;
      cap_valid_r <= 1'b0;
      cap_set_r   <= 1'b0;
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
        if (i_set_wr) begin
          cap_sec_r   <= i_set_time.sec;
          cap_ns_r    <= i_set_time.ns;
          cap_subns_r <= i_set_time.subns;
        end else begin
          cap_sec_r   <= i_step_sec;
          cap_ns_r    <= i_step_ns;
          cap_subns_r <= i_step_subns;
        end
        ref_r <= i_bus_time;
      end
    end
  end

  // Check against the bus time of the command cycle
  assign ns_bad = cap_ns_r >= NS_PER_SEC;
  assign ref_subns_sum = {1'b0, ref_r.subns} + {1'b0, cap_subns_r};
  assign ref_ns_sum = {1'b0, ref_r.ns} + {1'b0, cap_ns_r} + {{NS_W{1'b0}}, ref_subns_sum[SUBNS_W]};
  assign ref_wrap = ref_ns_sum >= {1'b0, NS_PER_SEC};
  assign ref_sec_sum = $signed({2'b00, ref_r.sec}) + CHK_SEC_W'(cap_sec_r);
  assign ref_sec_sum_inc = ref_sec_sum + CHK_SEC_W'(1);
  assign ref_negative = ref_wrap ? ref_sec_sum_inc[CHK_SEC_W-1] : ref_sec_sum[CHK_SEC_W-1];

  // New offset, normalized
  assign off_subns_sum = {1'b0, off_subns_r} + {1'b0, cap_subns_r};
  assign off_ns_sum = off_ns_r + cap_ns_r + NS_W'(off_subns_sum[SUBNS_W]);
  assign off_ns_wrapped = {2'b00, off_ns_r} + {2'b00, cap_ns_r} +
      {{(NS_W + 1) {1'b0}}, off_subns_sum[SUBNS_W]} - {2'b00, NS_PER_SEC};
  assign off_wrap = !off_ns_wrapped[NS_W+1];
  assign off_sec_sum = off_sec_r + cap_sec_r;
  assign off_sec_sum_inc = off_sec_r + cap_sec_r + 1'b1;

  assign chk_refuse_nxt = cap_set_r ? ns_bad : (ns_bad || ref_negative);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r  <= 1'b0;
      chk_set_r    <= 1'b0;
      chk_refuse_r <= 1'b0;
      chk_sec_r    <= '0;
      chk_ns_r     <= '0;
      chk_subns_r  <= '0;
    end else begin
      chk_valid_r <= cap_valid_r;
      if (cap_valid_r) begin
        chk_set_r    <= cap_set_r;
        chk_refuse_r <= chk_refuse_nxt;
        if (cap_set_r) begin
          chk_sec_r   <= cap_sec_r;
          chk_ns_r    <= cap_ns_r;
          chk_subns_r <= cap_subns_r;
        end else begin
          chk_sec_r   <= off_wrap ? off_sec_sum_inc : off_sec_sum;
          chk_ns_r    <= off_wrap ? off_ns_wrapped[NS_W-1:0] : off_ns_sum;
          chk_subns_r <= off_subns_sum[SUBNS_W-1:0];
        end
      end
    end
  end

  // Apply
  assign o_apply_step = chk_valid_r && !chk_set_r && !chk_refuse_r;
  assign o_apply_set  = chk_valid_r && chk_set_r && !chk_refuse_r;
  assign refused_chk  = chk_valid_r && chk_refuse_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_sec_r     <= '0;
      off_ns_r      <= '0;
      off_subns_r   <= '0;
      cnt_step_r    <= '0;
      cnt_set_r     <= '0;
      cnt_refused_r <= '0;
      evt_refused_r <= 1'b0;
    end else begin
      if (o_apply_step) begin
        off_sec_r   <= chk_sec_r;
        off_ns_r    <= chk_ns_r;
        off_subns_r <= chk_subns_r;
      end else if (o_apply_set) begin
        off_sec_r   <= '0;
        off_ns_r    <= '0;
        off_subns_r <= '0;
      end
      cnt_step_r    <= cnt_step_r + CNT_W'(o_apply_step);
      cnt_set_r     <= cnt_set_r + CNT_W'(o_apply_set);
      cnt_refused_r <= cnt_refused_r + CNT_W'(refused_busy) + CNT_W'(refused_chk);
      evt_refused_r <= (refused_busy != 2'd0) || refused_chk;
    end
  end

  assign o_off_sec = off_sec_r;
  assign o_off_ns = off_ns_r;
  assign o_off_subns = off_subns_r;
  assign o_set_time = {chk_sec_r, chk_ns_r, chk_subns_r};
  assign o_cnt_step = cnt_step_r;
  assign o_cnt_set = cnt_set_r;
  assign o_cnt_refused = cnt_refused_r;
  assign o_evt_refused = evt_refused_r;

`ifndef SYNTHESIS
  // Offset stays normalized
  a_off_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) off_ns_r < NS_PER_SEC);

  // One command in the pipeline at a time
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cap_valid_r && chk_valid_r));

  // A set applies only with a valid ns field
  a_set_ns_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply_set |-> chk_ns_r < NS_PER_SEC);
`endif

endmodule
