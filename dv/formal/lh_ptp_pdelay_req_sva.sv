// Concurrent assertions of the lh_ptp_pdelay_req proof, for simulation
module lh_ptp_pdelay_req_sva #(
    parameter int TIMER_W = 4
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_clear,
    input logic                                     o_preq_valid,
    input logic                                     i_preq_ready,
    input lh_engine_pkg::preq_state_e               state_r,
    input logic                       [TIMER_W-1:0] timer_r,
    input logic                                     clean,
    input logic                                     calc_valid,
    input logic                       [        5:0] calc_stages,
    input logic                       [       23:0] o_cnt,
    input logic                                     o_outstanding,
    input logic                                     o_link_valid,
    input logic                                     due_r
);

  import lh_engine_pkg::*;

  localparam int BOUND = (1 << TIMER_W) + 8;
  localparam logic [N_PCNT-1:0] OUTCOMES = (N_PCNT'(1) << PCNT_REQ_ABANDONED) | (N_PCNT'(1) << PCNT_SAMPLE)
      | (N_PCNT'(1) << PCNT_LOST) | (N_PCNT'(1) << PCNT_MULTI) | (N_PCNT'(1) << PCNT_EPOCH);

  logic take;
  logic outcome;
  logic open_r;
  logic [7:0] open_age_r;
  logic waiting;
  logic [N_PCNT-1:0] outcomes;
  logic t1_reported_r;
  int unsigned exchanges_seen;
  int unsigned samples_seen;
  int unsigned long_seen;

  assign take = o_preq_valid && i_preq_ready;
  assign outcome = (state_r == PREQ_EVAL && !clean) || (state_r == PREQ_CALC && calc_valid);
  assign waiting = state_r inside {PREQ_TAKEN, PREQ_OPEN};
  assign outcomes = o_cnt & OUTCOMES;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      open_r <= 1'b0;
      open_age_r <= '0;
    end else if (take) begin
      open_r <= 1'b1;
      open_age_r <= 8'd1;
    end else if (outcome) begin
      open_r <= 1'b0;
      open_age_r <= '0;
    end else if (open_r && open_age_r != '1) begin
      open_age_r <= open_age_r + 8'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || take) begin
      t1_reported_r <= 1'b0;
    end else if (o_cnt[PCNT_REQ_SENT]) begin
      t1_reported_r <= 1'b1;
    end
  end

  // Exchanges ended, samples among them, and exchanges held past one interval, for the testbench
  initial exchanges_seen = 0;
  initial samples_seen = 0;
  initial long_seen = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && !i_clear && outcome) begin
      exchanges_seen <= exchanges_seen + 1;
      if (open_age_r >= 8'(1 << TIMER_W)) long_seen <= long_seen + 1;
    end
    if (i_rst_n && o_link_valid) begin
      samples_seen <= samples_seen + 1;
    end
  end

  // At most one exchange
  a_one_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) take |-> !open_r);
  a_open_state :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) open_r == !(state_r inside {PREQ_IDLE, PREQ_ASK}));
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_outstanding |-> open_r);

  // The request stays offered until it is taken, unless a clear withdraws it
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_preq_valid && !i_preq_ready && !i_clear |=> o_preq_valid || i_clear || !i_rst_n);

  // One counted outcome per take
  a_outcome_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) outcome |-> open_r);
  a_counted :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && !i_clear |=> (outcomes != '0) == $past(outcome) || !i_rst_n);
  a_counted_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(outcomes));
  a_sent_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_cnt[PCNT_REQ_SENT] |-> open_r && !t1_reported_r);
  a_link_sample :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_link_valid == o_cnt[PCNT_SAMPLE]);

  // Every open exchange ends within the bound
  a_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) open_age_r <= 8'(BOUND));

  // A due request is offered as soon as nothing is held, and stays due until then
  a_due_raised :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && due_r && state_r == PREQ_IDLE && !i_clear |=> state_r == PREQ_ASK || i_clear || !i_rst_n);
  a_due_kept :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && due_r && state_r != PREQ_IDLE && !i_clear |=> due_r || i_clear || !i_rst_n);

  // Induction helpers of the proof
  a_timer :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      waiting |-> 9'(open_age_r) + 9'(timer_r) <= 9'(1 << TIMER_W));
  a_calc_one :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) state_r == PREQ_CALC |-> $onehot(calc_stages));
  a_calc_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) state_r != PREQ_CALC |-> calc_stages == '0);
  a_calc_age :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) state_r == PREQ_CALC |-> open_age_r >= 8'd2);
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r inside {PREQ_IDLE, PREQ_ASK, PREQ_TAKEN, PREQ_OPEN, PREQ_CLOSE, PREQ_EVAL, PREQ_CALC});

endmodule

bind lh_ptp_pdelay_req lh_ptp_pdelay_req_sva #(
    .TIMER_W(TIMER_W)
) u_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .o_preq_valid(o_preq_valid),
    .i_preq_ready(i_preq_ready),
    .state_r(state_r),
    .timer_r(timer_r),
    .clean(clean),
    .calc_valid(calc_valid),
    .calc_stages({
      u_calc.valid_1_r, u_calc.valid_2_r, u_calc.valid_3_r, u_calc.valid_4_r, u_calc.valid_5_r, u_calc.valid_6_r
    }),
    .o_cnt(o_cnt),
    .o_outstanding(o_outstanding),
    .o_link_valid(o_link_valid),
    .due_r(due_r)
);
