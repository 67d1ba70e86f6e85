// Proof checker of lh_ptp_pdelay_req: one exchange at a time, one counted outcome per take, within a bound
module lh_ptp_pdelay_req_fv #(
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

  // An open exchange closes at the next due time, at most 2^TIMER_W cycles after its take, and its outcome
  // follows the close by at most seven cycles
  localparam int BOUND = (1 << TIMER_W) + 8;
  localparam logic [N_PCNT-1:0] OUTCOMES = (N_PCNT'(1) << PCNT_REQ_ABANDONED) | (N_PCNT'(1) << PCNT_SAMPLE)
      | (N_PCNT'(1) << PCNT_LOST) | (N_PCNT'(1) << PCNT_MULTI) | (N_PCNT'(1) << PCNT_EPOCH);

  logic started_r = 1'b0;
  logic checking;
  logic take;
  logic outcome;
  logic open_r;
  logic [7:0] open_age_r;
  logic asked_r;
  logic outcome_r;
  logic [N_PCNT-1:0] counted;
  logic waiting;
  logic t1_reported_r;
  logic due_idle_r;
  logic due_busy_r;

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  assign checking = started_r && i_rst_n;

  // The checker's own copy of the open exchange, from the take to its outcome
  assign take = o_preq_valid && i_preq_ready;
  assign outcome = (state_r == PREQ_EVAL && !clean) || (state_r == PREQ_CALC && calc_valid);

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

  always_ff @(posedge i_clk) begin
    asked_r <= i_rst_n && !i_clear && o_preq_valid && !i_preq_ready;
    outcome_r <= i_rst_n && !i_clear && outcome;
    due_idle_r <= i_rst_n && !i_clear && due_r && state_r == PREQ_IDLE;
    due_busy_r <= i_rst_n && !i_clear && due_r && state_r != PREQ_IDLE;
  end

  assign counted = o_cnt & OUTCOMES;
  assign waiting = state_r inside {PREQ_TAKEN, PREQ_OPEN};

  always_comb begin
    if (checking) begin
      // At most one exchange: a take only with none open
      a_one_open : assert (!take || !open_r);
      a_open_state : assert (open_r == !(state_r inside {PREQ_IDLE, PREQ_ASK}));
      a_outstanding : assert (!o_outstanding || open_r);

      // The request stays offered until it is taken, unless a clear withdraws it
      a_valid_held : assert (!asked_r || o_preq_valid || i_clear);

      // An outcome only ends an open exchange, and each one is counted exactly once in the next cycle
      a_outcome_open : assert (!outcome || open_r);
      a_counted : assert (outcome_r == (counted != '0));
      a_counted_once : assert ((counted & (counted - 1'b1)) == '0);
      // The egress report of a request is counted at most once, while the request is open
      a_sent_once : assert (!o_cnt[PCNT_REQ_SENT] || (open_r && !t1_reported_r));
      a_link_sample : assert (o_link_valid == o_cnt[PCNT_SAMPLE]);

      // A due request is offered as soon as nothing is held, and stays due until then
      a_due_raised : assert (!due_idle_r || state_r == PREQ_ASK || i_clear);
      a_due_kept : assert (!due_busy_r || due_r || i_clear);

      // Every open exchange ends within the bound
      a_bound : assert (open_age_r <= 8'(BOUND));

      // The timer runs down to the close, and the arithmetic holds one exchange while it calculates
      a_timer : assert (!waiting || 9'(open_age_r) + 9'(timer_r) <= 9'(1 << TIMER_W));
      a_calc_one : assert (state_r != PREQ_CALC || (calc_stages != '0 && (calc_stages & (calc_stages - 1'b1)) == '0));
      a_calc_idle : assert (state_r == PREQ_CALC || calc_stages == '0);
      a_calc_age : assert (state_r != PREQ_CALC || open_age_r >= 8'd2);
      a_state_known :
      assert (state_r inside {PREQ_IDLE, PREQ_ASK, PREQ_TAKEN, PREQ_OPEN, PREQ_CLOSE, PREQ_EVAL, PREQ_CALC});
    end
  end

  // Reachability of each kind of outcome
  always_comb begin
    if (checking) begin
      c_sample : cover (outcome_r && o_cnt[PCNT_SAMPLE]);
      c_multi : cover (outcome_r && o_cnt[PCNT_MULTI]);
      c_lost : cover (outcome_r && o_cnt[PCNT_LOST]);
      c_abandoned : cover (outcome_r && o_cnt[PCNT_REQ_ABANDONED]);
      c_epoch : cover (outcome_r && o_cnt[PCNT_EPOCH]);
      c_long : cover (outcome && open_age_r >= 8'(1 << TIMER_W));
    end
  end

endmodule

bind lh_ptp_pdelay_req lh_ptp_pdelay_req_fv #(
    .TIMER_W(TIMER_W)
) u_fv (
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
