// Servo micro-sequencer.
// A run walks through named steps. An add on the shared adder takes three cycles (operands, low half, high
// half), a product waits for the multiplier, and a branch takes one cycle. The run commits a fixed number
// of cycles after its start, whatever path it took, unless a restart, enable going low or, for an update, a
// bus step we did not command cancels it. A bus step in the commit cycle itself still cancels an update.
// A link delay run is two adds that fill the idle datapath, and an update or holdover entry that starts
// during one simply takes the datapath over.
module lh_servo_seq
  import lh_servo_pkg::*;
  import lh_servo_dp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Run control from the shell
    input logic i_init,
    input logic i_extern,
    input logic i_extern_next,
    input logic i_abandon,
    input logic i_start_update,
    input logic i_start_hold,
    input logic i_start_link,
    input logic i_coarse,

    // Branch conditions
    input servo_state_e i_state,
    input logic         i_above_step,
    input logic         i_after_step,
    input logic         i_anchor_skip,
    input logic         i_delay_valid,
    input logic         i_outlier,
    input logic         i_sec_last,
    input logic         i_mul_done,

    output step_e                o_step,
    output logic           [1:0] o_phase,
    output logic                 o_alu_last,
    output logic                 o_mul_start,
    output logic                 o_running,
    output logic                 o_hold_run,
    output logic                 o_discard,
    output logic                 o_commit_due,
    output logic                 o_commit,
    output servo_outcome_e       o_outcome,
    output logic                 o_link_run,
    output logic                 o_link_commit
);

  localparam int LAT_W = 8;

  step_e step_r;
  step_e return_r;
  logic [1:0] phase_r;
  logic running_r;
  logic hold_run_r;
  logic link_run_r;
  logic [LAT_W-1:0] latency_r;
  servo_outcome_e outcome_r;
  logic commit_due;
  logic commit;
  logic discard_r;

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

  // Sequencing
  logic alu_last;
  logic step_done;
  step_e step_next;
  step_e return_next;
  servo_outcome_e outcome_next;

  assign alu_last = !step_is_mul && !step_is_branch && phase_r == 2'd2;
  assign step_done = alu_last || (step_is_mul && i_mul_done) || (step_is_branch && step_r != S_WAIT);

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
        case (i_state)
          SERVO_START: begin
            if (i_above_step && !i_after_step) begin
              step_next = S_NEG_OFFSET;
              outcome_next = OUTCOME_STEP;
            end else begin
              step_next = S_WAIT;
              outcome_next = OUTCOME_ANCHOR;
            end
          end
          SERVO_FREQ: begin
            if (i_anchor_skip) begin
              step_next = S_WAIT;
              outcome_next = OUTCOME_SKIP;
            end else begin
              step_next = S_DMS;
              outcome_next = OUTCOME_FREQ;
            end
          end
          SERVO_DELAY: begin
            step_next = i_delay_valid ? S_CMP_FLOOR : S_WAIT;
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
        if (i_outlier) begin
          step_next = S_WAIT;
          outcome_next = OUTCOME_OUTLIER;
        end else if (i_above_step) begin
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
      S_CMP_SEC:    step_next = i_sec_last ? S_STEP_NS : S_CMP_SEC;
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
      // Link delay sample
      S_LINK_DIFF:  step_next = S_LINK_NEW;
      S_LINK_NEW:   step_next = S_IDLE;
      default:      step_next = step_r;
    endcase
  end

  // Commit at a fixed distance from the start. The update's measurement was registered once before its
  // start, hence the one cycle less than the holdover entry.
  assign commit_due = running_r && latency_r == (hold_run_r ? LAT_W'(HOLD_LATENCY - 2) :
      LAT_W'(SERVO_LATENCY - 3));
  assign commit = commit_due && !i_init && !i_abandon &&
      (hold_run_r || (!discard_r && !i_extern && !i_extern_next));

  // A bus step we did not command makes the run's measurement stale. The run goes on to its commit cycle
  // without committing, so the datapath stays busy for the same time as after any other measurement.
  // A holdover entry is not stale and still commits, and the bus step then wins on the state.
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
      link_run_r <= 1'b0;
      step_r <= S_IDLE;
      return_r <= S_WAIT;
      phase_r <= '0;
      latency_r <= '0;
      outcome_r <= OUTCOME_NONE;
    end else if (i_start_update || i_start_hold) begin
      running_r <= 1'b1;
      hold_run_r <= i_start_hold;
      link_run_r <= 1'b0;
      latency_r <= '0;
      phase_r <= '0;
      if (i_start_hold) begin
        step_r <= S_LOAD_FAVG;
        outcome_r <= OUTCOME_HOLD;
      end else begin
        step_r <= i_coarse ? S_COARSE_SEC : S_SUM;
        outcome_r <= i_coarse ? OUTCOME_STEP : OUTCOME_NONE;
      end
    end else if (i_init || i_abandon || commit_due) begin
      running_r <= 1'b0;
      link_run_r <= 1'b0;
      step_r <= S_IDLE;
      phase_r <= '0;
    end else if (i_start_link) begin
      link_run_r <= 1'b1;
      step_r <= S_LINK_DIFF;
      phase_r <= '0;
    end else if (link_run_r) begin
      if (step_done) begin
        link_run_r <= step_next != S_IDLE;
        step_r <= step_next;
        phase_r <= '0;
      end else begin
        phase_r <= phase_r + 2'd1;
      end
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

  assign o_step = step_r;
  assign o_phase = phase_r;
  assign o_alu_last = alu_last;
  assign o_mul_start = running_r && step_is_mul && phase_r == 2'd0;
  assign o_running = running_r;
  assign o_hold_run = hold_run_r;
  assign o_discard = discard_r;
  assign o_commit_due = commit_due;
  assign o_commit = commit;
  assign o_outcome = outcome_r;
  assign o_link_run = link_run_r;
  assign o_link_commit = link_run_r && step_r == S_LINK_NEW && alu_last && !i_init && !i_abandon;

`ifndef SYNTHESIS
  // Every run reaches its wait step before the commit cycle
  a_run_finished :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) commit_due |-> step_r == S_WAIT);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (i_start_update || i_start_hold) |-> !running_r && !(i_start_update && i_start_hold));

  // A link run only fills an idle datapath, and its steps are adds alone. An update or holdover entry that
  // starts in the same cycle takes the datapath instead.
  a_link_start_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_start_link |-> !running_r && !link_run_r);

  a_link_run_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) link_run_r |-> !running_r && !o_mul_start);

  a_link_run_length :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (i_start_link && !i_start_update && !i_start_hold)
      ##1 (!i_start_update && !i_start_hold && !i_init && !i_abandon)[*(LINK_RUN_CYCLES - 1)]
      ##1 (!i_init && !i_abandon) |-> o_link_commit);
`endif

endmodule
