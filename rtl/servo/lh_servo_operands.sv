// Servo operand tables.
// For each step of a run we select the two operands and the carry of the shared adder, and the operands of
// the multiplier, from the measurement, the servo state and the run's temporaries. Nothing is added here.
module lh_servo_operands
  import lh_pkg::*;
  import lh_servo_pkg::*;
  import lh_servo_dp_pkg::*;
(
    input servo_cfg_t                i_cfg,
    input logic       [ADDEND_W-1:0] i_addend_min,
    input logic       [ADDEND_W-1:0] i_addend_max,
    input step_e                     i_step,
    input ptp_meas_t                 i_meas,

    // Servo state
    input logic         i_locked,
    input ival_t        i_delay,
    input logic         i_delay_valid,
    input freq_t        i_fbase,
    input freq_t        i_integ,
    input freq_t        i_favg,
    input ival_t        i_anchor_ms,
    input logic  [31:0] i_dev,

    // Run inputs, temporaries and flags
    input logic                          i_delay_update,
    input logic        [  SPACING_W-1:0] i_spacing,
    input logic        [    SHIFT_W-1:0] i_shift,
    input wide_t                         i_t0,
    input wide_t                         i_t1,
    input wide_t                         i_abs,
    input wide_t                         i_rate,
    input wide_t                         i_int_term,
    input wide_t                         i_prop_term,
    input logic signed [           63:0] i_delay_new,
    input logic                          i_delay_valid_new,
    input logic signed [           63:0] i_error,
    input logic signed [           63:0] i_integ_new,
    input logic        [SEC_INDEX_W-1:0] i_sec_index,
    input logic signed [STEP_SECS_W-1:0] i_step_sec,
    input logic                          i_below,
    input logic                          i_above,
    input logic signed [           79:0] i_product,

    // Link delay sample of a link run, and whether it starts the filter
    input ival_t i_link_delay,
    input logic  i_link_fresh,

    output wide_t              o_alu_a,
    output wide_t              o_alu_b,
    output logic               o_alu_cin,
    output logic signed [47:0] o_mul_a,
    output logic        [31:0] o_mul_b,
    output logic               o_mul_wide
);

  localparam int K_RATE_W = 28;
  localparam logic [K_RATE_W-1:0] K_RATE = K_RATE_W'(216_172_782);
  localparam logic signed [WIDE_W-1:0] SEC_IVAL = WIDE_W'(64'sd65_536_000_000_000);
  localparam logic [31:0] NS_MAX = 32'd999_999_999;
  localparam int RECIP_W = 25;

  // Reciprocals round(2^24 / n) at entry n mod 16, so that the legal spacings 1 to 16 index all 16 entries
  localparam logic [RECIP_W-1:0] RECIP[16] = '{
      RECIP_W'(1048576),
      RECIP_W'(16777216),
      RECIP_W'(8388608),
      RECIP_W'(5592405),
      RECIP_W'(4194304),
      RECIP_W'(3355443),
      RECIP_W'(2796203),
      RECIP_W'(2396745),
      RECIP_W'(2097152),
      RECIP_W'(1864135),
      RECIP_W'(1677722),
      RECIP_W'(1525201),
      RECIP_W'(1398101),
      RECIP_W'(1290555),
      RECIP_W'(1198373),
      RECIP_W'(1118481)
  };

  function automatic logic signed [47:0] sat48(input wide_t value);
    if (value[WIDE_W-1:47] == '0 || value[WIDE_W-1:47] == '1) begin
      return value[47:0];
    end
    return value[WIDE_W-1] ? 48'sh8000_0000_0000 : 48'sh7FFF_FFFF_FFFF;
  endfunction

  function automatic wide_t ns_to_ival(input logic [31:0] ns);
    return WIDE_W'({ns, 16'h0000});
  endfunction

  // Whole seconds as intervals, for -3..2 s
  function automatic wide_t seconds(input logic signed [STEP_SECS_W-1:0] sec);
    case (sec)
      STEP_SECS_W'(-3): return -(SEC_IVAL * 3);
      STEP_SECS_W'(-2): return -(SEC_IVAL * 2);
      STEP_SECS_W'(-1): return -SEC_IVAL;
      STEP_SECS_W'(1): return SEC_IVAL;
      STEP_SECS_W'(2): return SEC_IVAL * 2;
      default: return '0;
    endcase
  endfunction

  // Product terms
  wide_t product_wide;
  wide_t product_shifted;
  logic product_low_zero;
  logic [SHIFT_MAX-1:0] low_mask;

  assign product_wide = WIDE_W'(i_product);
  assign product_shifted = WIDE_W'(i_product >>> i_shift);
  assign low_mask = SHIFT_MAX'(((SHIFT_MAX + 1)'(1) << i_shift) - (SHIFT_MAX + 1)'(1));
  assign product_low_zero = (i_product[SHIFT_MAX-1:0] & low_mask) == '0;

  // Clamp bounds in 2^-48 ns per cycle
  wide_t bound_lo;
  wide_t bound_hi;

  assign bound_lo = WIDE_W'({i_addend_min, 16'h0000});
  assign bound_hi = WIDE_W'({i_addend_max, 16'hFFFF});

  logic coarse_zero;
  logic [15:0] kp;
  logic [15:0] ki;

  assign coarse_zero = i_meas.coarse_ns == '0 && i_meas.coarse_subns == '0;
  assign kp = i_locked ? i_cfg.kp_trk : i_cfg.kp_acq;
  assign ki = i_locked ? i_cfg.ki_trk : i_cfg.ki_acq;

  // Adder operands
  always_comb begin
    o_alu_a   = '0;
    o_alu_b   = '0;
    o_alu_cin = 1'b0;
    case (i_step)
      S_SUM: begin
        o_alu_a = widen(i_meas.ms);
        o_alu_b = widen(i_meas.sm);
      end
      S_DIFF: begin
        o_alu_a   = i_t0 >>> 1;
        o_alu_b   = ~widen(i_delay);
        o_alu_cin = 1'b1;
      end
      S_DELAY_NEW: begin
        if (i_delay_update && i_delay_valid) begin
          o_alu_a = widen(i_delay);
          o_alu_b = i_t1 >>> i_cfg.delay_shift;
        end else if (i_delay_update) begin
          o_alu_a = i_t0 >>> 1;
        end else begin
          o_alu_a = widen(i_delay);
        end
      end
      S_ERROR: begin
        o_alu_a   = widen(i_meas.ms);
        o_alu_b   = i_delay_valid_new ? ~widen(i_delay_new) : '1;
        o_alu_cin = 1'b1;
      end
      S_ABS: begin
        o_alu_a   = i_error[63] ? ~widen(i_error) : widen(i_error);
        o_alu_cin = i_error[63];
      end
      S_CMP_STEP: begin
        o_alu_a   = ns_to_ival(i_cfg.step_thresh);
        o_alu_b   = ~i_abs;
        o_alu_cin = 1'b1;
      end
      S_CMP_FLOOR: begin
        o_alu_a   = ns_to_ival(i_cfg.outlier_floor);
        o_alu_b   = ~i_abs;
        o_alu_cin = 1'b1;
      end
      S_CMP_DEV: begin
        o_alu_a   = product_wide >>> 4;
        o_alu_b   = ~i_abs;
        o_alu_cin = 1'b1;
      end
      S_CMP_WINDOW: begin
        o_alu_a   = ns_to_ival(i_cfg.lock_window);
        o_alu_b   = ~i_abs;
        o_alu_cin = 1'b1;
      end
      S_DEV_DIFF: begin
        o_alu_a   = i_abs[WIDE_W-1:32] != '0 ? WIDE_W'(32'hFFFF_FFFF) : i_abs;
        o_alu_b   = ~WIDE_W'(i_dev);
        o_alu_cin = 1'b1;
      end
      S_DEV_NEW: begin
        o_alu_a = WIDE_W'(i_dev);
        o_alu_b = i_t1 >>> 4;
      end
      S_NEG_Q, S_NEG_E: begin
        o_alu_a   = ~product_shifted;
        o_alu_cin = product_low_zero;
      end
      S_INT_TERM, S_PROP_TERM: begin
        o_alu_a = product_wide >>> 16;
      end
      S_SUM_BASE: begin
        o_alu_a = widen(i_fbase);
        o_alu_b = widen(i_integ);
      end
      S_SUM_INT: begin
        o_alu_a = i_t0;
        o_alu_b = i_int_term;
      end
      S_INTEG: begin
        o_alu_a   = i_t0;
        o_alu_b   = ~widen(i_fbase);
        o_alu_cin = 1'b1;
      end
      S_SUM_PROP: begin
        o_alu_a = i_t0;
        o_alu_b = i_prop_term;
      end
      S_FAVG_SUM: begin
        o_alu_a = widen(i_fbase);
        o_alu_b = widen(i_integ_new);
      end
      S_FAVG_DIFF: begin
        o_alu_a   = i_t1;
        o_alu_b   = ~widen(i_favg);
        o_alu_cin = 1'b1;
      end
      S_FAVG_NEW: begin
        o_alu_a = widen(i_favg);
        o_alu_b = i_t1 >>> i_cfg.favg_shift;
      end
      S_DMS: begin
        o_alu_a   = widen(i_meas.ms);
        o_alu_b   = ~widen(i_anchor_ms);
        o_alu_cin = 1'b1;
      end
      S_FBASE_NEW: begin
        o_alu_a = widen(i_fbase);
        o_alu_b = WIDE_W'(sat48(i_rate));
      end
      S_NEG_OFFSET: begin
        o_alu_a   = ~widen(i_error);
        o_alu_cin = 1'b1;
      end
      S_CMP_SEC: begin
        o_alu_a   = i_t1;
        o_alu_b   = ~seconds(i_sec_index - SEC_INDEX_W'(2));
        o_alu_cin = 1'b1;
      end
      S_STEP_NS: begin
        o_alu_a   = i_t1;
        o_alu_b   = ~seconds(i_step_sec);
        o_alu_cin = 1'b1;
      end
      S_COARSE_SEC: begin
        o_alu_a   = ~WIDE_W'($signed(i_meas.coarse_sec));
        o_alu_cin = coarse_zero;
      end
      S_COARSE_NS: begin
        o_alu_a   = coarse_zero ? '0 : ns_to_ival(NS_MAX + 32'd1);
        o_alu_b   = ~WIDE_W'({i_meas.coarse_ns, i_meas.coarse_subns});
        o_alu_cin = 1'b1;
      end
      S_LOAD_FBASE: begin
        o_alu_a = widen(i_fbase);
      end
      S_LOAD_FAVG: begin
        o_alu_a = widen(i_favg);
      end
      S_CLAMP_LO: begin
        o_alu_a   = i_t0;
        o_alu_b   = ~bound_lo;
        o_alu_cin = 1'b1;
      end
      S_CLAMP_HI: begin
        o_alu_a   = bound_hi;
        o_alu_b   = ~i_t0;
        o_alu_cin = 1'b1;
      end
      S_CLAMP_SEL: begin
        o_alu_a = i_below ? bound_lo : (i_above ? bound_hi : i_t0);
      end
      S_LINK_DIFF: begin
        o_alu_a   = widen(i_link_delay);
        o_alu_b   = ~widen(i_delay);
        o_alu_cin = 1'b1;
      end
      S_LINK_NEW: begin
        if (i_link_fresh) begin
          o_alu_a = widen(i_link_delay);
        end else begin
          o_alu_a = widen(i_delay);
          o_alu_b = i_t1 >>> i_cfg.delay_shift;
        end
      end
      default: ;
    endcase
  end

  // Multiplier operands
  always_comb begin
    o_mul_a = '0;
    o_mul_b = '0;
    o_mul_wide = 1'b0;
    case (i_step)
      S_MUL_RECIP: begin
        o_mul_a = sat48(i_t0);
        o_mul_b = 32'(RECIP[i_spacing[3:0]]);
        o_mul_wide = 1'b1;
      end
      S_MUL_RATE_Q: begin
        o_mul_a = i_product[71:24];
        o_mul_b = 32'(K_RATE);
        o_mul_wide = 1'b1;
      end
      S_MUL_RATE_E: begin
        o_mul_a = sat48(widen(i_error));
        o_mul_b = 32'(K_RATE);
        o_mul_wide = 1'b1;
      end
      S_MUL_DEV: begin
        o_mul_a = 48'(i_dev);
        o_mul_b = 32'(i_cfg.outlier_mult);
      end
      S_MUL_KI: begin
        o_mul_a = sat48(i_rate);
        o_mul_b = 32'(ki);
      end
      S_MUL_KP: begin
        o_mul_a = sat48(i_rate);
        o_mul_b = 32'(kp);
      end
      default: ;
    endcase
  end

  // Settings and measurement fields that the rest of the servo uses
  // The top bit of the spacing is set only for 16, whose entry 0 no other legal spacing reaches.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_fields = ^{i_cfg.enable, i_cfg.lock_count, i_cfg.outlier_max, i_cfg.holdover_timeout,
      i_meas.coarse, i_meas.sm_fresh, i_meas.seq_id, i_meas.sm_seq_id, i_meas.log_interval, i_meas.epoch,
      i_spacing[SPACING_W-1]};

endmodule
