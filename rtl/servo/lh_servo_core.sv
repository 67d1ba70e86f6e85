// Servo datapath and servo state.
// A run is either an update for one accepted measurement or the entry into holdover. lh_servo_seq steps
// through it, lh_servo_operands selects the operands of each step, and here sit the shared 68-bit adder, the
// multiplier, the run's temporaries and the servo state. The state takes the temporaries in one commit cycle
// at a fixed distance from the start, whatever path the run took. In peer-to-peer mode short link runs in
// between feed each link delay sample to the delay filter.
module lh_servo_core
  import lh_pkg::*;
  import lh_servo_pkg::*;
  import lh_servo_dp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input servo_cfg_t i_cfg,
    input logic [ADDEND_W-1:0] i_addend_min,
    input logic [ADDEND_W-1:0] i_addend_max,

    // Control from the shell
    input logic                     i_init,
    input logic      [ADDEND_W-1:0] i_init_addend,
    input logic                     i_extern,
    input logic                     i_extern_next,
    input logic                     i_abandon,
    input logic                     i_start_update,
    input ptp_meas_t                i_meas,
    input logic                     i_start_hold,
    input logic                     i_p2p,
    input logic                     i_start_link,
    input ival_t                    i_link_delay,

    // Run status and results, valid with o_commit
    output logic                            o_running,
    output logic                            o_running_update,
    output logic                            o_commit_due,
    output logic                            o_commit,
    output servo_outcome_e                  o_outcome,
    output logic                            o_clamped,
    output logic                            o_lock_event,
    output ival_t                           o_offset,
    output logic           [  ADDEND_W-1:0] o_addend,
    output freq_t                           o_freq_full,
    output logic           [STEP_SEC_W-1:0] o_step_sec,
    output logic           [          31:0] o_step_ns,
    output logic           [          15:0] o_step_subns,
    output logic                            o_link_run,
    output logic                            o_link_commit,

    // Servo state
    output servo_state_e                o_state,
    output logic                        o_locked,
    output logic                        o_holdover,
    output ival_t                       o_last_offset,
    output ival_t                       o_delay,
    output logic                        o_delay_valid,
    output logic         [ADDEND_W-1:0] o_freq,
    output freq_t                       o_fbase,
    output freq_t                       o_favg,
    output freq_t                       o_integ,
    output logic         [        31:0] o_dev
);

  // Sequencer
  step_e step;
  logic [1:0] phase;
  logic alu_last;
  logic running;
  logic hold_run;
  logic discard;
  logic commit_due;
  logic commit;
  servo_outcome_e outcome;
  logic link_run;
  logic link_commit;

  // Run inputs
  ptp_meas_t meas_r;
  logic delay_update_r;
  logic anchor_skip_r;
  logic [SPACING_W-1:0] spacing_r;
  logic [SHIFT_W-1:0] shift_r;
  logic [ADDEND_W-1:0] clamp_min_r;
  logic [ADDEND_W-1:0] clamp_max_r;

  // Temporaries
  wide_t t0_r;
  wide_t t1_r;
  wide_t abs_r;
  wide_t rate_r;
  wide_t int_term_r;
  wide_t prop_term_r;
  logic signed [63:0] delay_new_r;
  logic delay_valid_new_r;
  logic signed [63:0] error_r;
  logic signed [63:0] fbase_new_r;
  logic signed [63:0] integ_new_r;
  logic signed [63:0] favg_new_r;
  logic [31:0] dev_new_r;
  logic [STEP_SEC_W-1:0] step_sec_r;
  logic [31:0] step_ns_r;
  logic [15:0] step_subns_r;
  logic [SEC_INDEX_W-1:0] sec_index_r;
  logic [SEC_CMP-1:0] sec_ge_r;

  // Flags
  logic above_step_r;
  logic above_floor_r;
  logic above_dev_r;
  logic in_window_r;
  logic below_r;
  logic above_r;
  logic clamped_r;

  // Servo state
  servo_state_e state_r;
  freq_t fbase_r;
  freq_t integ_r;
  freq_t favg_r;
  ival_t delay_r;
  logic delay_valid_r;
  logic [31:0] dev_r;
  logic locked_r;
  logic [7:0] lock_cnt_r;
  logic [7:0] out_cnt_r;
  ival_t anchor_ms_r;
  logic [PTP_SEQ_W-1:0] anchor_seq_r;
  logic [PTP_SEQ_W-1:0] trig_seq_r;
  logic trig_valid_r;
  logic holdover_r;
  logic after_step_r;
  ival_t offset_r;
  logic [ADDEND_W-1:0] freq_r;

  // Link samples taken since the first frequency estimate: one, and the one that started the filter again
  logic link_seen_r;
  logic link_clean_r;
  logic link_fresh;

  // Multiplier
  logic mul_start;
  logic signed [47:0] mul_a;
  logic [31:0] mul_b;
  logic mul_wide;
  logic mul_done;
  logic signed [79:0] product;

  lh_servo_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mul_start),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .i_wide   (mul_wide),
      .o_done   (mul_done),
      .o_product(product)
  );

  // Step seconds from the comparisons
  logic signed [STEP_SECS_W-1:0] step_sec_value;

  always_comb begin
    step_sec_value = STEP_SECS_W'(-3);
    for (int k = 0; k < SEC_CMP; k++) begin
      step_sec_value = step_sec_value + STEP_SECS_W'(sec_ge_r[k]);
    end
  end

  logic [7:0] lock_cnt_base;
  logic [7:0] lock_cnt_next;
  logic outlier;

  assign lock_cnt_base = state_r == SERVO_HOLDOVER ? 8'd0 : lock_cnt_r;
  assign lock_cnt_next = lock_cnt_base + 8'd1;
  assign outlier = locked_r && i_cfg.outlier_mult != '0 && above_floor_r && above_dev_r &&
      out_cnt_r < i_cfg.outlier_max;

  // A link sample starts the filter when there is none yet, and again at the second sample after the first
  // frequency estimate, the first that can have been measured entirely on the corrected frequency
  assign link_fresh = !delay_valid_r || (trig_valid_r && link_seen_r && !link_clean_r);

  // Operands
  wide_t alu_a;
  wide_t alu_b;
  logic  alu_cin;

  lh_servo_operands u_operands (
      .i_cfg            (i_cfg),
      .i_addend_min     (clamp_min_r),
      .i_addend_max     (clamp_max_r),
      .i_step           (step),
      .i_meas           (meas_r),
      .i_locked         (locked_r),
      .i_delay          (delay_r),
      .i_delay_valid    (delay_valid_r),
      .i_fbase          (fbase_r),
      .i_integ          (integ_r),
      .i_favg           (favg_r),
      .i_anchor_ms      (anchor_ms_r),
      .i_dev            (dev_r),
      .i_delay_update   (delay_update_r),
      .i_spacing        (spacing_r),
      .i_shift          (shift_r),
      .i_t0             (t0_r),
      .i_t1             (t1_r),
      .i_abs            (abs_r),
      .i_rate           (rate_r),
      .i_int_term       (int_term_r),
      .i_prop_term      (prop_term_r),
      .i_delay_new      (delay_new_r),
      .i_delay_valid_new(delay_valid_new_r),
      .i_error          (error_r),
      .i_integ_new      (integ_new_r),
      .i_sec_index      (sec_index_r),
      .i_step_sec       (step_sec_value),
      .i_below          (below_r),
      .i_above          (above_r),
      .i_product        (product),
      .i_link_delay     (i_link_delay),
      .i_link_fresh     (link_fresh),
      .o_alu_a          (alu_a),
      .o_alu_b          (alu_b),
      .o_alu_cin        (alu_cin),
      .o_mul_a          (mul_a),
      .o_mul_b          (mul_b),
      .o_mul_wide       (mul_wide)
  );

  // Adder: operands, low half, high half
  wide_t op_a_r;
  wide_t op_b_r;
  logic op_cin_r;
  logic [HALF_W-1:0] low_sum_r;
  logic low_carry_r;
  logic [HALF_W-1:0] high_sum;
  wide_t result;
  logic result_neg;

  always_ff @(posedge i_clk) begin
    if (phase == 2'd0) begin
      op_a_r   <= alu_a;
      op_b_r   <= alu_b;
      op_cin_r <= alu_cin;
    end
    if (phase == 2'd1) begin
      {low_carry_r, low_sum_r} <= {1'b0, op_a_r[HALF_W-1:0]} + {1'b0, op_b_r[HALF_W-1:0]} +
          (HALF_W + 1)'(op_cin_r);
    end
  end

  assign high_sum = op_a_r[WIDE_W-1:HALF_W] + op_b_r[WIDE_W-1:HALF_W] + HALF_W'(low_carry_r);
  assign result = {high_sum, low_sum_r};
  assign result_neg = high_sum[HALF_W-1];

  // Sequencer
  logic sec_last;

  assign sec_last = sec_index_r == SEC_INDEX_W'(SEC_CMP - 1);

  lh_servo_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init        (i_init),
      .i_extern      (i_extern),
      .i_extern_next (i_extern_next),
      .i_abandon     (i_abandon),
      .i_start_update(i_start_update),
      .i_start_hold  (i_start_hold),
      .i_start_link  (i_start_link),
      .i_coarse      (i_meas.coarse),
      .i_state       (state_r),
      .i_above_step  (above_step_r),
      .i_after_step  (after_step_r),
      .i_anchor_skip (anchor_skip_r),
      .i_delay_valid (delay_valid_new_r),
      .i_outlier     (outlier),
      .i_sec_last    (sec_last),
      .i_mul_done    (mul_done),
      .o_step        (step),
      .o_phase       (phase),
      .o_alu_last    (alu_last),
      .o_mul_start   (mul_start),
      .o_running     (running),
      .o_hold_run    (hold_run),
      .o_discard     (discard),
      .o_commit_due  (commit_due),
      .o_commit      (commit),
      .o_outcome     (outcome),
      .o_link_run    (link_run),
      .o_link_commit (link_commit)
  );

  // Run inputs
  logic [PTP_SEQ_W-1:0] trig_distance;
  logic [PTP_SEQ_W-1:0] anchor_distance;

  assign trig_distance   = i_meas.sm_seq_id - trig_seq_r;
  assign anchor_distance = i_meas.seq_id - anchor_seq_r;

  always_ff @(posedge i_clk) begin
    if (i_start_update) begin
      meas_r <= i_meas;
      delay_update_r <= !i_p2p && i_meas.sm_fresh && trig_valid_r && trig_distance != '0 &&
          !trig_distance[15];
      anchor_skip_r <= anchor_distance == '0 || anchor_distance > PTP_SEQ_W'(SPACING_MAX);
      spacing_r <= anchor_distance[SPACING_W-1:0];
      shift_r <= SHIFT_W'(8'sd24 + i_meas.log_interval);
    end
  end

  // Clamp range, taken in a run's start cycle and held to its commit, so that every clamp of the run uses the
  // same bounds whatever is written meanwhile. For an update they are the bounds of its measurement's cycle.
  // The load follows the idle flop rather than the late start decision.
  always_ff @(posedge i_clk) begin
    if (!running) begin
      clamp_min_r <= i_addend_min;
      clamp_max_r <= i_addend_max;
    end
  end

  // Temporaries and flags, written in the last cycle of their step
  always_ff @(posedge i_clk) begin
    if (i_start_update || i_start_hold) begin
      clamped_r   <= 1'b0;
      sec_index_r <= '0;
    end
    if ((running || link_run) && alu_last) begin
      case (step)
        S_SUM: t0_r <= result;
        S_DIFF, S_LINK_DIFF: t1_r <= result;
        S_DELAY_NEW: begin
          delay_new_r <= result[63:0];
          delay_valid_new_r <= delay_valid_r || delay_update_r;
        end
        S_ERROR: error_r <= result[63:0];
        S_ABS: abs_r <= result;
        S_CMP_STEP: above_step_r <= result_neg;
        S_CMP_FLOOR: above_floor_r <= result_neg;
        S_CMP_DEV: above_dev_r <= result_neg;
        S_CMP_WINDOW: in_window_r <= !result_neg;
        S_DEV_DIFF: t1_r <= result;
        S_DEV_NEW: dev_new_r <= result[31:0];
        S_NEG_Q, S_NEG_E: rate_r <= result;
        S_INT_TERM: int_term_r <= result;
        S_PROP_TERM: prop_term_r <= result;
        S_SUM_BASE, S_SUM_INT, S_SUM_PROP: t0_r <= result;
        S_INTEG: integ_new_r <= result[63:0];
        S_FAVG_SUM, S_FAVG_DIFF: t1_r <= result;
        S_FAVG_NEW: favg_new_r <= result[63:0];
        S_DMS: t0_r <= result;
        S_FBASE_NEW: begin
          fbase_new_r <= result[63:0];
          t0_r <= widen(result[63:0]);
        end
        S_NEG_OFFSET: t1_r <= widen(result[63:0]);
        S_CMP_SEC: begin
          sec_ge_r[sec_index_r] <= !result_neg;
          sec_index_r <= sec_index_r + SEC_INDEX_W'(1);
        end
        S_STEP_NS: begin
          step_sec_r <= STEP_SEC_W'(step_sec_value);
          step_ns_r <= result[47:16];
          step_subns_r <= result[15:0];
        end
        S_COARSE_SEC: step_sec_r <= result[STEP_SEC_W-1:0];
        S_COARSE_NS: begin
          step_ns_r <= result[47:16];
          step_subns_r <= result[15:0];
        end
        S_LOAD_FBASE, S_LOAD_FAVG: t0_r <= result;
        S_CLAMP_LO: below_r <= result_neg;
        S_CLAMP_HI: above_r <= result_neg;
        S_CLAMP_SEL: begin
          t0_r <= result;
          clamped_r <= clamped_r || below_r || above_r;
        end
        default: ;
      endcase
    end
  end

  // Servo state
  logic take_lock;

  assign take_lock = !locked_r && in_window_r && lock_cnt_next >= i_cfg.lock_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      state_r <= SERVO_START;
      fbase_r <= !i_rst_n ? freq_t'({ADDEND_NOMINAL, 16'h0000}) : freq_t'({i_init_addend, 16'h0000});
      favg_r <= !i_rst_n ? freq_t'({ADDEND_NOMINAL, 16'h0000}) : freq_t'({i_init_addend, 16'h0000});
      freq_r <= !i_rst_n ? ADDEND_NOMINAL : freq_r;
      integ_r <= '0;
      delay_r <= '0;
      delay_valid_r <= 1'b0;
      dev_r <= '0;
      locked_r <= 1'b0;
      lock_cnt_r <= '0;
      out_cnt_r <= '0;
      anchor_ms_r <= '0;
      anchor_seq_r <= '0;
      trig_seq_r <= '0;
      trig_valid_r <= 1'b0;
      holdover_r <= 1'b0;
      after_step_r <= 1'b0;
      offset_r <= '0;
      link_seen_r <= 1'b0;
      link_clean_r <= 1'b0;
    end else if (i_extern) begin
      state_r <= SERVO_START;
      integ_r <= '0;
      locked_r <= 1'b0;
      lock_cnt_r <= '0;
      out_cnt_r <= '0;
      dev_r <= '0;
      holdover_r <= 1'b0;
      // a holdover entry committing as the bus step arrives
      if (commit) begin
        freq_r  <= t0_r[55:16];
        fbase_r <= favg_r;
      end
    end else if (commit) begin
      if (!hold_run && !meas_r.coarse) begin
        delay_r <= delay_new_r;
        delay_valid_r <= delay_valid_new_r;
        offset_r <= error_r;
      end
      case (outcome)
        OUTCOME_ANCHOR, OUTCOME_SKIP: begin
          anchor_ms_r  <= meas_r.ms;
          anchor_seq_r <= meas_r.seq_id;
          if (outcome == OUTCOME_ANCHOR) begin
            state_r <= SERVO_FREQ;
            after_step_r <= 1'b0;
          end
        end
        OUTCOME_FREQ: begin
          fbase_r <= fbase_new_r;
          favg_r <= fbase_new_r;
          freq_r <= t0_r[55:16];
          trig_seq_r <= meas_r.seq_id;
          trig_valid_r <= 1'b1;
          state_r <= delay_valid_new_r ? SERVO_TRACK : SERVO_DELAY;
        end
        OUTCOME_STEP: begin
          freq_r <= t0_r[55:16];
          integ_r <= '0;
          locked_r <= 1'b0;
          lock_cnt_r <= '0;
          out_cnt_r <= '0;
          dev_r <= '0;
          holdover_r <= 1'b0;
          after_step_r <= 1'b1;
          state_r <= SERVO_START;
        end
        OUTCOME_OUTLIER: begin
          out_cnt_r <= out_cnt_r + 8'd1;
        end
        OUTCOME_TRACK: begin
          freq_r <= t0_r[55:16];
          integ_r <= integ_new_r;
          favg_r <= favg_new_r;
          dev_r <= dev_new_r;
          out_cnt_r <= '0;
          holdover_r <= 1'b0;
          state_r <= SERVO_TRACK;
          if (!locked_r) begin
            lock_cnt_r <= in_window_r ? lock_cnt_next : 8'd0;
            locked_r   <= take_lock;
          end
        end
        OUTCOME_HOLD: begin
          freq_r   <= t0_r[55:16];
          fbase_r  <= favg_r;
          integ_r  <= '0;
          locked_r <= 1'b0;
          if (!discard) begin
            holdover_r <= 1'b1;
            state_r <= SERVO_HOLDOVER;
          end
        end
        default: ;
      endcase
    end

    // A link run never meets an update's commit, but it can meet a bus step
    if (i_rst_n && link_commit) begin
      delay_r <= result[63:0];
      delay_valid_r <= 1'b1;
      if (trig_valid_r) link_seen_r <= 1'b1;
      if (trig_valid_r && link_seen_r) link_clean_r <= 1'b1;
    end
  end

  // Outputs
  assign o_running = running;
  assign o_running_update = running && !hold_run && !discard;
  assign o_commit_due = commit_due;
  assign o_commit = commit;
  assign o_outcome = outcome;
  assign o_clamped = clamped_r;
  assign o_lock_event = outcome == OUTCOME_TRACK && take_lock;
  assign o_offset = error_r;
  assign o_addend = t0_r[55:16];
  assign o_freq_full = t0_r[63:0];
  assign o_step_sec = step_sec_r;
  assign o_step_ns = step_ns_r;
  assign o_step_subns = step_subns_r;
  assign o_link_run = link_run;
  assign o_link_commit = link_commit;

  assign o_state = state_r;
  assign o_locked = locked_r;
  assign o_holdover = holdover_r;
  assign o_last_offset = offset_r;
  assign o_delay = delay_r;
  assign o_delay_valid = delay_valid_r;
  assign o_freq = freq_r;
  assign o_fbase = fbase_r;
  assign o_favg = favg_r;
  assign o_integ = integ_r;
  assign o_dev = dev_r;

  // Settings and measurement fields that the shell or the start cycle use
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_fields = ^{i_cfg.enable, i_cfg.holdover_timeout, meas_r.sm_seq_id, meas_r.epoch,
      meas_r.log_interval, meas_r.sm_fresh};

`ifndef SYNTHESIS
  // The addend written lies inside the range that the run's clamps used
  a_addend_in_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      commit && outcome inside {OUTCOME_FREQ, OUTCOME_STEP, OUTCOME_TRACK, OUTCOME_HOLD} &&
      clamp_min_r <= clamp_max_r |-> o_addend >= clamp_min_r && o_addend <= clamp_max_r);

  // An update in peer-to-peer mode leaves the filtered delay as it found it
  a_p2p_delay_kept :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      commit && i_p2p && !hold_run && !meas_r.coarse |->
      delay_new_r == delay_r && delay_valid_new_r == delay_valid_r);

  a_link_commit_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) link_commit |-> !commit && !running);

  a_locked_in_track :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) locked_r |-> state_r == SERVO_TRACK);

  // The supported intervals keep the rate shift inside the product
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      running && !hold_run |-> shift_r inside {[8 : 27]});

  // An exact 68-bit sum: the operands never carry past the top
  a_sum_exact :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (running || link_run) && alu_last |->
      result == op_a_r + op_b_r + WIDE_W'(op_cin_r));
`endif

endmodule
