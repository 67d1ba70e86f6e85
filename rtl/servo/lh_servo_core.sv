// Servo datapath, micro-sequencer and servo state.
// A run is either an update for one accepted measurement or the entry into holdover. The sequencer walks
// through named steps, each an add on the shared 68-bit adder (three cycles: operands, low half, high half),
// a product on the shared multiplier, or a one-cycle branch. Results go to temporaries, and the servo state
// takes them in one commit cycle at a fixed distance from the start, whatever path the run took.
module lh_servo_core
  import lh_pkg::*;
  import lh_servo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input servo_cfg_t i_cfg,
    input logic [39:0] i_addend_min,
    input logic [39:0] i_addend_max,

    // Control from the shell
    input logic             i_init,
    input logic      [39:0] i_init_addend,
    input logic             i_extern,
    input logic             i_abandon,
    input logic             i_start_update,
    input ptp_meas_t        i_meas,
    input logic             i_start_hold,

    // Run status and results, valid with o_commit
    output logic                  o_running,
    output logic                  o_running_update,
    output logic                  o_commit_due,
    output logic                  o_commit,
    output servo_outcome_e        o_outcome,
    output logic                  o_clamped,
    output logic                  o_lock_event,
    output ival_t                 o_offset,
    output logic           [39:0] o_addend,
    output freq_t                 o_freq_full,
    output logic           [47:0] o_step_sec,
    output logic           [31:0] o_step_ns,
    output logic           [15:0] o_step_subns,

    // Servo state
    output servo_state_e        o_state,
    output logic                o_locked,
    output logic                o_holdover,
    output ival_t               o_last_offset,
    output ival_t               o_delay,
    output logic                o_delay_valid,
    output logic         [39:0] o_freq,
    output freq_t               o_fbase,
    output freq_t               o_favg,
    output freq_t               o_integ,
    output logic         [31:0] o_dev
);

  localparam int W = 68;
  localparam int HALF_W = W / 2;
  localparam int LAT_W = 8;
  localparam logic [27:0] K_RATE = 28'd216_172_782;
  localparam logic signed [W-1:0] SEC_IVAL = 68'sd65_536_000_000_000;
  localparam logic [31:0] NS_MAX = 32'd999_999_999;

  typedef logic signed [W-1:0] wide_t;

  typedef enum logic [5:0] {
    S_IDLE,
    S_SUM,
    S_DIFF,
    S_DELAY_NEW,
    S_ERROR,
    S_ABS,
    S_CMP_STEP,
    S_DISPATCH,
    S_DMS,
    S_MUL_RECIP,
    S_MUL_RATE_Q,
    S_NEG_Q,
    S_FBASE_NEW,
    S_CMP_FLOOR,
    S_MUL_DEV,
    S_CMP_DEV,
    S_OUTLIER,
    S_CMP_WINDOW,
    S_DEV_DIFF,
    S_DEV_NEW,
    S_MUL_RATE_E,
    S_NEG_E,
    S_MUL_KI,
    S_INT_TERM,
    S_MUL_KP,
    S_PROP_TERM,
    S_SUM_BASE,
    S_SUM_INT,
    S_INTEG,
    S_SUM_PROP,
    S_FAVG_SUM,
    S_FAVG_DIFF,
    S_FAVG_NEW,
    S_NEG_OFFSET,
    S_CMP_SEC,
    S_STEP_NS,
    S_COARSE_SEC,
    S_COARSE_NS,
    S_LOAD_FBASE,
    S_LOAD_FAVG,
    S_CLAMP_LO,
    S_CLAMP_HI,
    S_CLAMP_SEL,
    S_WAIT
  } step_e;

  // Reciprocals round(2^24 / n)
  localparam logic [24:0] RECIP[1:16] = '{
      25'd16777216,
      25'd8388608,
      25'd5592405,
      25'd4194304,
      25'd3355443,
      25'd2796203,
      25'd2396745,
      25'd2097152,
      25'd1864135,
      25'd1677722,
      25'd1525201,
      25'd1398101,
      25'd1290555,
      25'd1198373,
      25'd1118481,
      25'd1048576
  };

  function automatic wide_t widen(input logic signed [63:0] value);
    return W'(value);
  endfunction

  function automatic logic signed [47:0] sat48(input wide_t value);
    if (value[W-1:47] == '0 || value[W-1:47] == '1) begin
      return value[47:0];
    end
    return value[W-1] ? 48'sh8000_0000_0000 : 48'sh7FFF_FFFF_FFFF;
  endfunction

  function automatic wide_t ns_to_ival(input logic [31:0] ns);
    return W'({ns, 16'h0000});
  endfunction

  // Whole seconds as intervals, for -3..2 s
  function automatic wide_t seconds(input logic signed [2:0] sec);
    case (sec)
      -3'sd3:  return -(SEC_IVAL * 3);
      -3'sd2:  return -(SEC_IVAL * 2);
      -3'sd1:  return -SEC_IVAL;
      3'sd1:   return SEC_IVAL;
      3'sd2:   return SEC_IVAL * 2;
      default: return '0;
    endcase
  endfunction

  // Sequencer
  step_e step_r;
  step_e return_r;
  logic [1:0] phase_r;
  logic running_r;
  logic hold_run_r;
  logic [LAT_W-1:0] latency_r;
  servo_outcome_e outcome_r;
  logic commit_due;
  logic commit;
  logic discard_r;

  // Run inputs
  ptp_meas_t meas_r;
  logic delay_update_r;
  logic anchor_skip_r;
  logic [4:0] spacing_r;
  logic [4:0] shift_r;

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
  logic [47:0] step_sec_r;
  logic [31:0] step_ns_r;
  logic [15:0] step_subns_r;
  logic [2:0] sec_index_r;
  logic [4:0] sec_ge_r;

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
  logic [39:0] freq_r;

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

  // Step kinds
  logic step_is_mul;
  logic step_is_branch;

  always_comb begin
    step_is_mul = 1'b0;
    step_is_branch = 1'b0;
    case (step_r)
      S_MUL_RECIP, S_MUL_RATE_Q, S_MUL_DEV, S_MUL_RATE_E, S_MUL_KI, S_MUL_KP: step_is_mul = 1'b1;
      S_IDLE, S_DISPATCH, S_OUTLIER, S_WAIT: step_is_branch = 1'b1;
      default: ;
    endcase
  end

  // Product terms
  wide_t product_wide;
  wide_t product_shifted;
  logic product_low_zero;
  logic [26:0] low_mask;

  assign product_wide = W'(product);
  assign product_shifted = W'(product >>> shift_r);
  assign low_mask = 27'((28'd1 << shift_r) - 28'd1);
  assign product_low_zero = (product[26:0] & low_mask) == '0;

  // Clamp bounds in 2^-48 ns per cycle
  wide_t bound_lo;
  wide_t bound_hi;

  assign bound_lo = W'({i_addend_min, 16'h0000});
  assign bound_hi = W'({i_addend_max, 16'hFFFF});

  // Step seconds from the comparisons
  logic signed [2:0] step_sec_value;

  always_comb begin
    step_sec_value = -3'sd3;
    for (int k = 0; k < 5; k++) begin
      step_sec_value = step_sec_value + 3'(sec_ge_r[k]);
    end
  end

  logic coarse_zero;
  logic [7:0] lock_cnt_base;
  logic [7:0] lock_cnt_next;
  logic outlier;
  logic [15:0] kp;
  logic [15:0] ki;

  assign coarse_zero = meas_r.coarse_ns == '0 && meas_r.coarse_subns == '0;
  assign lock_cnt_base = state_r == SERVO_HOLDOVER ? 8'd0 : lock_cnt_r;
  assign lock_cnt_next = lock_cnt_base + 8'd1;
  assign outlier = locked_r && i_cfg.outlier_mult != '0 && above_floor_r && above_dev_r &&
      out_cnt_r < i_cfg.outlier_max;
  assign kp = locked_r ? i_cfg.kp_trk : i_cfg.kp_acq;
  assign ki = locked_r ? i_cfg.ki_trk : i_cfg.ki_acq;

  // Operands
  wide_t alu_a;
  wide_t alu_b;
  logic  alu_cin;

  always_comb begin
    alu_a   = '0;
    alu_b   = '0;
    alu_cin = 1'b0;
    case (step_r)
      S_SUM: begin
        alu_a = widen(meas_r.ms);
        alu_b = widen(meas_r.sm);
      end
      S_DIFF: begin
        alu_a   = t0_r >>> 1;
        alu_b   = ~widen(delay_r);
        alu_cin = 1'b1;
      end
      S_DELAY_NEW: begin
        if (delay_update_r && delay_valid_r) begin
          alu_a = widen(delay_r);
          alu_b = t1_r >>> i_cfg.delay_shift;
        end else if (delay_update_r) begin
          alu_a = t0_r >>> 1;
        end else begin
          alu_a = widen(delay_r);
        end
      end
      S_ERROR: begin
        alu_a   = widen(meas_r.ms);
        alu_b   = delay_valid_new_r ? ~widen(delay_new_r) : '1;
        alu_cin = 1'b1;
      end
      S_ABS: begin
        alu_a   = error_r[63] ? ~widen(error_r) : widen(error_r);
        alu_cin = error_r[63];
      end
      S_CMP_STEP: begin
        alu_a   = ns_to_ival(i_cfg.step_thresh);
        alu_b   = ~abs_r;
        alu_cin = 1'b1;
      end
      S_CMP_FLOOR: begin
        alu_a   = ns_to_ival(i_cfg.outlier_floor);
        alu_b   = ~abs_r;
        alu_cin = 1'b1;
      end
      S_CMP_DEV: begin
        alu_a   = product_wide >>> 4;
        alu_b   = ~abs_r;
        alu_cin = 1'b1;
      end
      S_CMP_WINDOW: begin
        alu_a   = ns_to_ival(i_cfg.lock_window);
        alu_b   = ~abs_r;
        alu_cin = 1'b1;
      end
      S_DEV_DIFF: begin
        alu_a   = abs_r[W-1:32] != '0 ? W'(32'hFFFF_FFFF) : abs_r;
        alu_b   = ~W'(dev_r);
        alu_cin = 1'b1;
      end
      S_DEV_NEW: begin
        alu_a = W'(dev_r);
        alu_b = t1_r >>> 4;
      end
      S_NEG_Q, S_NEG_E: begin
        alu_a   = ~product_shifted;
        alu_cin = product_low_zero;
      end
      S_INT_TERM, S_PROP_TERM: begin
        alu_a = product_wide >>> 16;
      end
      S_SUM_BASE: begin
        alu_a = widen(fbase_r);
        alu_b = widen(integ_r);
      end
      S_SUM_INT: begin
        alu_a = t0_r;
        alu_b = int_term_r;
      end
      S_INTEG: begin
        alu_a   = t0_r;
        alu_b   = ~widen(fbase_r);
        alu_cin = 1'b1;
      end
      S_SUM_PROP: begin
        alu_a = t0_r;
        alu_b = prop_term_r;
      end
      S_FAVG_SUM: begin
        alu_a = widen(fbase_r);
        alu_b = widen(integ_new_r);
      end
      S_FAVG_DIFF: begin
        alu_a   = t1_r;
        alu_b   = ~widen(favg_r);
        alu_cin = 1'b1;
      end
      S_FAVG_NEW: begin
        alu_a = widen(favg_r);
        alu_b = t1_r >>> i_cfg.favg_shift;
      end
      S_DMS: begin
        alu_a   = widen(meas_r.ms);
        alu_b   = ~widen(anchor_ms_r);
        alu_cin = 1'b1;
      end
      S_FBASE_NEW: begin
        alu_a = widen(fbase_r);
        alu_b = W'(sat48(rate_r));
      end
      S_NEG_OFFSET: begin
        alu_a   = ~widen(error_r);
        alu_cin = 1'b1;
      end
      S_CMP_SEC: begin
        alu_a   = t1_r;
        alu_b   = ~seconds(sec_index_r - 3'd2);
        alu_cin = 1'b1;
      end
      S_STEP_NS: begin
        alu_a   = t1_r;
        alu_b   = ~seconds(step_sec_value);
        alu_cin = 1'b1;
      end
      S_COARSE_SEC: begin
        alu_a   = ~W'($signed(meas_r.coarse_sec));
        alu_cin = coarse_zero;
      end
      S_COARSE_NS: begin
        alu_a   = coarse_zero ? '0 : ns_to_ival(NS_MAX + 32'd1);
        alu_b   = ~W'({meas_r.coarse_ns, meas_r.coarse_subns});
        alu_cin = 1'b1;
      end
      S_LOAD_FBASE: begin
        alu_a = widen(fbase_r);
      end
      S_LOAD_FAVG: begin
        alu_a = widen(favg_r);
      end
      S_CLAMP_LO: begin
        alu_a   = t0_r;
        alu_b   = ~bound_lo;
        alu_cin = 1'b1;
      end
      S_CLAMP_HI: begin
        alu_a   = bound_hi;
        alu_b   = ~t0_r;
        alu_cin = 1'b1;
      end
      S_CLAMP_SEL: begin
        alu_a = below_r ? bound_lo : (above_r ? bound_hi : t0_r);
      end
      default: ;
    endcase
  end

  // Multiplier operands
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    mul_wide = 1'b0;
    case (step_r)
      S_MUL_RECIP: begin
        mul_a = sat48(t0_r);
        mul_b = 32'(RECIP[spacing_r]);
        mul_wide = 1'b1;
      end
      S_MUL_RATE_Q: begin
        mul_a = product[71:24];
        mul_b = 32'(K_RATE);
        mul_wide = 1'b1;
      end
      S_MUL_RATE_E: begin
        mul_a = sat48(widen(error_r));
        mul_b = 32'(K_RATE);
        mul_wide = 1'b1;
      end
      S_MUL_DEV: begin
        mul_a = 48'(dev_r);
        mul_b = 32'(i_cfg.outlier_mult);
      end
      S_MUL_KI: begin
        mul_a = sat48(rate_r);
        mul_b = 32'(ki);
      end
      S_MUL_KP: begin
        mul_a = sat48(rate_r);
        mul_b = 32'(kp);
      end
      default: ;
    endcase
  end

  assign mul_start = running_r && step_is_mul && phase_r == 2'd0;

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
    if (phase_r == 2'd0) begin
      op_a_r   <= alu_a;
      op_b_r   <= alu_b;
      op_cin_r <= alu_cin;
    end
    if (phase_r == 2'd1) begin
      {low_carry_r, low_sum_r} <= {1'b0, op_a_r[HALF_W-1:0]} + {1'b0, op_b_r[HALF_W-1:0]} +
          (HALF_W + 1)'(op_cin_r);
    end
  end

  assign high_sum = op_a_r[W-1:HALF_W] + op_b_r[W-1:HALF_W] + HALF_W'(low_carry_r);
  assign result = {high_sum, low_sum_r};
  assign result_neg = high_sum[HALF_W-1];

  // Sequencing
  logic alu_last;
  logic step_done;
  step_e step_next;
  step_e return_next;
  servo_outcome_e outcome_next;

  assign alu_last  = !step_is_mul && !step_is_branch && phase_r == 2'd2;
  assign step_done = alu_last || (step_is_mul && mul_done) || (step_is_branch && step_r != S_WAIT);

  always_comb begin
    step_next = step_r;
    return_next = return_r;
    outcome_next = outcome_r;
    case (step_r)
      S_SUM:        step_next = S_DIFF;
      S_DIFF:       step_next = S_DELAY_NEW;
      S_DELAY_NEW:  step_next = S_ERROR;
      S_ERROR:      step_next = S_ABS;
      S_ABS:        step_next = S_CMP_STEP;
      S_CMP_STEP:   step_next = S_DISPATCH;
      S_DISPATCH: begin
        case (state_r)
          SERVO_START: begin
            if (above_step_r && !after_step_r) begin
              step_next = S_NEG_OFFSET;
              outcome_next = OUTCOME_STEP;
            end else begin
              step_next = S_WAIT;
              outcome_next = OUTCOME_ANCHOR;
            end
          end
          SERVO_FREQ: begin
            if (anchor_skip_r) begin
              step_next = S_WAIT;
              outcome_next = OUTCOME_SKIP;
            end else begin
              step_next = S_DMS;
              outcome_next = OUTCOME_FREQ;
            end
          end
          SERVO_DELAY: begin
            step_next = delay_valid_new_r ? S_CMP_FLOOR : S_WAIT;
            outcome_next = OUTCOME_NONE;
          end
          default: step_next = S_CMP_FLOOR;
        endcase
      end
      // Frequency estimate
      S_DMS:        step_next = S_MUL_RECIP;
      S_MUL_RECIP:  step_next = S_MUL_RATE_Q;
      S_MUL_RATE_Q: step_next = S_NEG_Q;
      S_NEG_Q:      step_next = S_FBASE_NEW;
      S_FBASE_NEW: begin
        step_next   = S_CLAMP_LO;
        return_next = S_WAIT;
      end
      // Tracking
      S_CMP_FLOOR:  step_next = S_MUL_DEV;
      S_MUL_DEV:    step_next = S_CMP_DEV;
      S_CMP_DEV:    step_next = S_OUTLIER;
      S_OUTLIER: begin
        if (outlier) begin
          step_next = S_WAIT;
          outcome_next = OUTCOME_OUTLIER;
        end else if (above_step_r) begin
          step_next = S_NEG_OFFSET;
          outcome_next = OUTCOME_STEP;
        end else begin
          step_next = S_CMP_WINDOW;
          outcome_next = OUTCOME_TRACK;
        end
      end
      S_CMP_WINDOW: step_next = S_DEV_DIFF;
      S_DEV_DIFF:   step_next = S_DEV_NEW;
      S_DEV_NEW:    step_next = S_MUL_RATE_E;
      S_MUL_RATE_E: step_next = S_NEG_E;
      S_NEG_E:      step_next = S_MUL_KI;
      S_MUL_KI:     step_next = S_INT_TERM;
      S_INT_TERM:   step_next = S_MUL_KP;
      S_MUL_KP:     step_next = S_PROP_TERM;
      S_PROP_TERM:  step_next = S_SUM_BASE;
      S_SUM_BASE:   step_next = S_SUM_INT;
      S_SUM_INT: begin
        step_next   = S_CLAMP_LO;
        return_next = S_INTEG;
      end
      S_INTEG:      step_next = S_SUM_PROP;
      S_SUM_PROP: begin
        step_next   = S_CLAMP_LO;
        return_next = S_FAVG_SUM;
      end
      S_FAVG_SUM:   step_next = S_FAVG_DIFF;
      S_FAVG_DIFF:  step_next = S_FAVG_NEW;
      S_FAVG_NEW:   step_next = S_WAIT;
      // Step from an offset
      S_NEG_OFFSET: step_next = S_CMP_SEC;
      S_CMP_SEC:    step_next = sec_index_r == 3'd4 ? S_STEP_NS : S_CMP_SEC;
      S_STEP_NS:    step_next = S_LOAD_FBASE;
      // Step from a coarse offset
      S_COARSE_SEC: step_next = S_COARSE_NS;
      S_COARSE_NS:  step_next = S_LOAD_FBASE;
      // Addend of a step or of holdover
      S_LOAD_FBASE, S_LOAD_FAVG: begin
        step_next   = S_CLAMP_LO;
        return_next = S_WAIT;
      end
      S_CLAMP_LO:   step_next = S_CLAMP_HI;
      S_CLAMP_HI:   step_next = S_CLAMP_SEL;
      S_CLAMP_SEL:  step_next = return_r;
      default:      step_next = step_r;
    endcase
  end

  // Commit at a fixed distance from the start. The update's measurement was registered once before its
  // start, hence the one cycle less than the holdover entry.
  assign commit_due = running_r && latency_r == (hold_run_r ? LAT_W'(HOLD_LATENCY - 2) :
      LAT_W'(SERVO_LATENCY - 3));
  assign commit = commit_due && !discard_r && !i_init && !i_extern && !i_abandon;

  // A bus step we did not command makes the run's measurement stale. The run goes on to its commit cycle
  // without committing, so the datapath stays busy for the same time as after any other measurement.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= 1'b0;
    end else if (i_start_update || i_start_hold) begin
      discard_r <= 1'b0;
    end else if (i_extern && running_r) begin
      discard_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      hold_run_r <= 1'b0;
      step_r <= S_IDLE;
      return_r <= S_WAIT;
      phase_r <= '0;
      latency_r <= '0;
      outcome_r <= OUTCOME_NONE;
    end else if (i_start_update || i_start_hold) begin
      running_r <= 1'b1;
      hold_run_r <= i_start_hold;
      latency_r <= '0;
      phase_r <= '0;
      if (i_start_hold) begin
        step_r <= S_LOAD_FAVG;
        outcome_r <= OUTCOME_HOLD;
      end else begin
        step_r <= i_meas.coarse ? S_COARSE_SEC : S_SUM;
        outcome_r <= i_meas.coarse ? OUTCOME_STEP : OUTCOME_NONE;
      end
    end else if (i_init || i_abandon || commit_due) begin
      running_r <= 1'b0;
      step_r <= S_IDLE;
      phase_r <= '0;
    end else if (running_r) begin
      latency_r <= latency_r + LAT_W'(1);
      if (step_done) begin
        step_r <= step_next;
        return_r <= return_next;
        outcome_r <= outcome_next;
        phase_r <= '0;
      end else if (!step_is_branch && !(step_is_mul && phase_r == 2'd1)) begin
        phase_r <= phase_r + 2'd1;
      end
    end
  end

  // Run inputs
  logic [PTP_SEQ_W-1:0] trig_distance;
  logic [PTP_SEQ_W-1:0] anchor_distance;

  assign trig_distance   = i_meas.sm_seq_id - trig_seq_r;
  assign anchor_distance = i_meas.seq_id - anchor_seq_r;

  always_ff @(posedge i_clk) begin
    if (i_start_update) begin
      meas_r <= i_meas;
      delay_update_r <= i_meas.sm_fresh && trig_valid_r && trig_distance != '0 && !trig_distance[15];
      anchor_skip_r <= anchor_distance == '0 || anchor_distance > 16'd16;
      spacing_r <= anchor_distance[4:0];
      shift_r <= 5'(8'sd24 + i_meas.log_interval);
    end
  end

  // Temporaries and flags, written in the last cycle of their step
  always_ff @(posedge i_clk) begin
    if (i_start_update || i_start_hold) begin
      clamped_r   <= 1'b0;
      sec_index_r <= '0;
    end
    if (running_r && alu_last) begin
      case (step_r)
        S_SUM: t0_r <= result;
        S_DIFF: t1_r <= result;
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
          sec_index_r <= sec_index_r + 3'd1;
        end
        S_STEP_NS: begin
          step_sec_r <= 48'(step_sec_value);
          step_ns_r <= result[47:16];
          step_subns_r <= result[15:0];
        end
        S_COARSE_SEC: step_sec_r <= result[47:0];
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
      freq_r <= !i_rst_n ? ADDEND_NOMINAL : i_init_addend;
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
    end else if (i_extern) begin
      state_r <= SERVO_START;
      integ_r <= '0;
      locked_r <= 1'b0;
      lock_cnt_r <= '0;
      out_cnt_r <= '0;
      dev_r <= '0;
      holdover_r <= 1'b0;
    end else if (commit) begin
      if (!hold_run_r && !meas_r.coarse) begin
        delay_r <= delay_new_r;
        delay_valid_r <= delay_valid_new_r;
        offset_r <= error_r;
      end
      case (outcome_r)
        OUTCOME_ANCHOR, OUTCOME_SKIP: begin
          anchor_ms_r  <= meas_r.ms;
          anchor_seq_r <= meas_r.seq_id;
          if (outcome_r == OUTCOME_ANCHOR) begin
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
          freq_r <= t0_r[55:16];
          fbase_r <= favg_r;
          integ_r <= '0;
          locked_r <= 1'b0;
          holdover_r <= 1'b1;
          state_r <= SERVO_HOLDOVER;
        end
        default: ;
      endcase
    end
  end

  // Outputs
  assign o_running = running_r;
  assign o_running_update = running_r && !hold_run_r && !discard_r;
  assign o_commit_due = commit_due;
  assign o_commit = commit;
  assign o_outcome = outcome_r;
  assign o_clamped = clamped_r;
  assign o_lock_event = outcome_r == OUTCOME_TRACK && take_lock;
  assign o_offset = error_r;
  assign o_addend = t0_r[55:16];
  assign o_freq_full = t0_r[63:0];
  assign o_step_sec = step_sec_r;
  assign o_step_ns = step_ns_r;
  assign o_step_subns = step_subns_r;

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
  // Every run reaches its wait step before the commit cycle
  a_run_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_due |-> step_r == S_WAIT);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_start_update || i_start_hold) |-> !running_r && !(i_start_update && i_start_hold));

  // The addend written lies inside the clamp range
  a_addend_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit && outcome_r inside {OUTCOME_FREQ, OUTCOME_STEP, OUTCOME_TRACK, OUTCOME_HOLD} &&
      i_addend_min <= i_addend_max |-> o_addend >= i_addend_min && o_addend <= i_addend_max);

  a_locked_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked_r |-> state_r == SERVO_TRACK);

  // The supported intervals keep the rate shift inside the product
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r && !hold_run_r |-> shift_r inside {[8 : 27]});

  // An exact 68-bit sum: the operands never carry past the top
  a_sum_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r && alu_last |->
      result == op_a_r + op_b_r + W'(op_cin_r));
`endif

endmodule
