// Time-of-day registers.
// Multi-word groups collect their lower words in staging registers and take effect when the highest-addressed word is
// written. That write loads the whole group into the configuration outputs and raises the group's pulse in the next
// cycle, so the counter always sees a complete value. Reading TIME_NS latches the bus time, epoch and UTC seconds for
// the other TIME_* words.
module lh_csr_tod
  import lh_pkg::*;
  import lh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    input  tod_bus_t i_tod,
    input  tod_sts_t i_tod_sts,
    output tod_cfg_t o_tod_cfg
);

  // Addresses
  localparam logic [CSR_ADDR_W-1:0] TIME_NS = CSR_TOD_BASE + 16'h000;
  localparam logic [CSR_ADDR_W-1:0] TIME_SEC_LO = CSR_TOD_BASE + 16'h004;
  localparam logic [CSR_ADDR_W-1:0] TIME_SEC_HI = CSR_TOD_BASE + 16'h008;
  localparam logic [CSR_ADDR_W-1:0] TIME_SUBNS = CSR_TOD_BASE + 16'h00C;
  localparam logic [CSR_ADDR_W-1:0] TIME_UTC_SEC_LO = CSR_TOD_BASE + 16'h010;
  localparam logic [CSR_ADDR_W-1:0] TIME_UTC_SEC_HI = CSR_TOD_BASE + 16'h014;
  localparam logic [CSR_ADDR_W-1:0] ADDEND_FRAC = CSR_TOD_BASE + 16'h020;
  localparam logic [CSR_ADDR_W-1:0] ADDEND_NS = CSR_TOD_BASE + 16'h024;
  localparam logic [CSR_ADDR_W-1:0] ADDEND_MIN_FRAC = CSR_TOD_BASE + 16'h028;
  localparam logic [CSR_ADDR_W-1:0] ADDEND_MIN_NS = CSR_TOD_BASE + 16'h02C;
  localparam logic [CSR_ADDR_W-1:0] ADDEND_MAX_FRAC = CSR_TOD_BASE + 16'h030;
  localparam logic [CSR_ADDR_W-1:0] ADDEND_MAX_NS = CSR_TOD_BASE + 16'h034;
  localparam logic [CSR_ADDR_W-1:0] STEP_SUBNS = CSR_TOD_BASE + 16'h040;
  localparam logic [CSR_ADDR_W-1:0] STEP_NS = CSR_TOD_BASE + 16'h044;
  localparam logic [CSR_ADDR_W-1:0] STEP_SEC_LO = CSR_TOD_BASE + 16'h048;
  localparam logic [CSR_ADDR_W-1:0] STEP_SEC_HI = CSR_TOD_BASE + 16'h04C;
  localparam logic [CSR_ADDR_W-1:0] SET_SUBNS = CSR_TOD_BASE + 16'h050;
  localparam logic [CSR_ADDR_W-1:0] SET_NS = CSR_TOD_BASE + 16'h054;
  localparam logic [CSR_ADDR_W-1:0] SET_SEC_LO = CSR_TOD_BASE + 16'h058;
  localparam logic [CSR_ADDR_W-1:0] SET_SEC_HI = CSR_TOD_BASE + 16'h05C;
  localparam logic [CSR_ADDR_W-1:0] SLEW_AMT_LO = CSR_TOD_BASE + 16'h060;
  localparam logic [CSR_ADDR_W-1:0] SLEW_AMT_HI = CSR_TOD_BASE + 16'h064;
  localparam logic [CSR_ADDR_W-1:0] SLEW_RATE = CSR_TOD_BASE + 16'h068;
  localparam logic [CSR_ADDR_W-1:0] SLEW_REMAIN_LO = CSR_TOD_BASE + 16'h06C;
  localparam logic [CSR_ADDR_W-1:0] SLEW_REMAIN_HI = CSR_TOD_BASE + 16'h070;
  localparam logic [CSR_ADDR_W-1:0] UTC_OFFSET = CSR_TOD_BASE + 16'h078;
  localparam logic [CSR_ADDR_W-1:0] UTC_PENDING = CSR_TOD_BASE + 16'h07C;
  localparam logic [CSR_ADDR_W-1:0] UTC_APPLY_SEC_LO = CSR_TOD_BASE + 16'h080;
  localparam logic [CSR_ADDR_W-1:0] UTC_APPLY_SEC_HI = CSR_TOD_BASE + 16'h084;
  localparam logic [CSR_ADDR_W-1:0] TOD_CTRL = CSR_TOD_BASE + 16'h088;
  localparam logic [CSR_ADDR_W-1:0] TOD_STATUS = CSR_TOD_BASE + 16'h08C;
  localparam logic [CSR_ADDR_W-1:0] SNAP_NS = CSR_TOD_BASE + 16'h090;
  localparam logic [CSR_ADDR_W-1:0] SNAP_SEC_LO = CSR_TOD_BASE + 16'h094;
  localparam logic [CSR_ADDR_W-1:0] SNAP_SEC_HI = CSR_TOD_BASE + 16'h098;
  localparam logic [CSR_ADDR_W-1:0] SNAP_SUBNS = CSR_TOD_BASE + 16'h09C;
  localparam logic [CSR_ADDR_W-1:0] SNAP_UTC_SEC_LO = CSR_TOD_BASE + 16'h0A0;
  localparam logic [CSR_ADDR_W-1:0] SNAP_UTC_SEC_HI = CSR_TOD_BASE + 16'h0A4;
  localparam logic [CSR_ADDR_W-1:0] CNT_STEP = CSR_TOD_BASE + 16'h0B0;
  localparam logic [CSR_ADDR_W-1:0] CNT_SET = CSR_TOD_BASE + 16'h0B4;
  localparam logic [CSR_ADDR_W-1:0] CNT_STEP_REFUSED = CSR_TOD_BASE + 16'h0B8;
  localparam logic [CSR_ADDR_W-1:0] CNT_ADDEND_CLAMP = CSR_TOD_BASE + 16'h0BC;
  localparam logic [CSR_ADDR_W-1:0] ADDEND_CUR_FRAC = CSR_TOD_BASE + 16'h0C0;
  localparam logic [CSR_ADDR_W-1:0] ADDEND_CUR_NS = CSR_TOD_BASE + 16'h0C4;

  // Clamp defaults, 2.9 ns and 3.1 ns rounded to 2^-32 ns
  localparam logic [39:0] ADDEND_MIN_DEFAULT = {8'd2, 32'hE666_6666};
  localparam logic [39:0] ADDEND_MAX_DEFAULT = {8'd3, 32'h1999_999A};
  localparam logic [31:0] SLEW_RATE_DEFAULT = 32'h0064_0000;

  // Bus copy, registered on entry like every consumer
  tod_bus_t tod_r;
  logic [47:0] utc_sec_r;

  // Full-time latch
  logic [47:0] latch_sec_r;
  logic [15:0] latch_subns_r;
  logic [3:0] latch_epoch_r;
  logic [47:0] latch_utc_sec_r;

  // Staging of the lower words
  logic [31:0] addend_frac_stage_r;
  logic [31:0] min_frac_stage_r;
  logic [7:0] min_ns_stage_r;
  logic [31:0] max_frac_stage_r;
  logic [15:0] step_subns_stage_r;
  logic [31:0] step_ns_stage_r;
  logic [31:0] step_sec_lo_stage_r;
  logic [15:0] set_subns_stage_r;
  logic [31:0] set_ns_stage_r;
  logic [31:0] set_sec_lo_stage_r;
  logic [31:0] slew_lo_stage_r;
  logic [15:0] utc_pending_stage_r;
  logic [31:0] utc_apply_lo_stage_r;

  // Values in force and command pulses
  logic [39:0] addend_r;
  logic addend_wr_r;
  logic [39:0] addend_min_r;
  logic [39:0] addend_max_r;
  logic clamp_wr_r;
  logic [47:0] step_sec_r;
  logic [31:0] step_ns_r;
  logic [15:0] step_subns_r;
  logic step_wr_r;
  ts_t set_time_r;
  logic set_wr_r;
  ival_t slew_amt_r;
  logic slew_wr_r;
  logic [31:0] slew_rate_r;
  logic [15:0] utc_pending_r;
  logic [47:0] utc_apply_sec_r;
  logic utc_wr_r;
  logic snap_req_r;

  // Write data merged with the register each word belongs to
  csr_word_t ones;
  csr_word_t new_addend_frac;
  csr_word_t new_addend_ns;
  csr_word_t new_min_frac;
  csr_word_t new_min_ns;
  csr_word_t new_max_frac;
  csr_word_t new_max_ns;
  csr_word_t new_step_subns;
  csr_word_t new_step_ns;
  csr_word_t new_step_sec_lo;
  csr_word_t new_step_sec_hi;
  csr_word_t new_set_subns;
  csr_word_t new_set_ns;
  csr_word_t new_set_sec_lo;
  csr_word_t new_set_sec_hi;
  csr_word_t new_slew_lo;
  csr_word_t new_slew_hi;
  csr_word_t new_slew_rate;
  csr_word_t new_utc_pending;
  csr_word_t new_utc_apply_lo;
  csr_word_t new_utc_apply_hi;

  assign ones = ones_written(i_wr.data, i_wr.strb);
  assign new_addend_frac = merge_bytes(addend_frac_stage_r, i_wr.data, i_wr.strb);
  assign new_addend_ns = merge_bytes(csr_word_t'(addend_r[39:32]), i_wr.data, i_wr.strb);
  assign new_min_frac = merge_bytes(min_frac_stage_r, i_wr.data, i_wr.strb);
  assign new_min_ns = merge_bytes(csr_word_t'(min_ns_stage_r), i_wr.data, i_wr.strb);
  assign new_max_frac = merge_bytes(max_frac_stage_r, i_wr.data, i_wr.strb);
  assign new_max_ns = merge_bytes(csr_word_t'(addend_max_r[39:32]), i_wr.data, i_wr.strb);
  assign new_step_subns = merge_bytes(csr_word_t'(step_subns_stage_r), i_wr.data, i_wr.strb);
  assign new_step_ns = merge_bytes(step_ns_stage_r, i_wr.data, i_wr.strb);
  assign new_step_sec_lo = merge_bytes(step_sec_lo_stage_r, i_wr.data, i_wr.strb);
  assign new_step_sec_hi = merge_bytes(csr_word_t'(step_sec_r[47:32]), i_wr.data, i_wr.strb);
  assign new_set_subns = merge_bytes(csr_word_t'(set_subns_stage_r), i_wr.data, i_wr.strb);
  assign new_set_ns = merge_bytes(set_ns_stage_r, i_wr.data, i_wr.strb);
  assign new_set_sec_lo = merge_bytes(set_sec_lo_stage_r, i_wr.data, i_wr.strb);
  assign new_set_sec_hi = merge_bytes(csr_word_t'(set_time_r.sec[47:32]), i_wr.data, i_wr.strb);
  assign new_slew_lo = merge_bytes(slew_lo_stage_r, i_wr.data, i_wr.strb);
  assign new_slew_hi = merge_bytes(slew_amt_r[63:32], i_wr.data, i_wr.strb);
  assign new_slew_rate = merge_bytes(slew_rate_r, i_wr.data, i_wr.strb);
  assign new_utc_pending = merge_bytes(csr_word_t'(utc_pending_stage_r), i_wr.data, i_wr.strb);
  assign new_utc_apply_lo = merge_bytes(utc_apply_lo_stage_r, i_wr.data, i_wr.strb);
  assign new_utc_apply_hi = merge_bytes(csr_word_t'(utc_apply_sec_r[47:32]), i_wr.data, i_wr.strb);

  // Bus copy and time latch
  always_ff @(posedge i_clk) begin
    tod_r <= i_tod;
    utc_sec_r <= i_tod_sts.utc_sec;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latch_sec_r <= '0;
      latch_subns_r <= '0;
      latch_epoch_r <= '0;
      latch_utc_sec_r <= '0;
    end else if (i_rd.en && i_rd.addr[CSR_ADDR_W-1:2] == TIME_NS[CSR_ADDR_W-1:2]) begin
      latch_sec_r <= tod_r.now.sec;
      latch_subns_r <= tod_r.now.subns;
      latch_epoch_r <= tod_r.epoch;
      latch_utc_sec_r <= utc_sec_r;
    end
  end

  // Staging registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addend_frac_stage_r <= ADDEND_NOMINAL[31:0];
      min_frac_stage_r <= ADDEND_MIN_DEFAULT[31:0];
      min_ns_stage_r <= ADDEND_MIN_DEFAULT[39:32];
      max_frac_stage_r <= ADDEND_MAX_DEFAULT[31:0];
      step_subns_stage_r <= '0;
      step_ns_stage_r <= '0;
      step_sec_lo_stage_r <= '0;
      set_subns_stage_r <= '0;
      set_ns_stage_r <= '0;
      set_sec_lo_stage_r <= '0;
      slew_lo_stage_r <= '0;
      utc_pending_stage_r <= '0;
      utc_apply_lo_stage_r <= '0;
    end else begin
      if (write_hit(i_wr, ADDEND_FRAC)) addend_frac_stage_r <= new_addend_frac;
      if (write_hit(i_wr, ADDEND_MIN_FRAC)) min_frac_stage_r <= new_min_frac;
      if (write_hit(i_wr, ADDEND_MIN_NS)) min_ns_stage_r <= new_min_ns[7:0];
      if (write_hit(i_wr, ADDEND_MAX_FRAC)) max_frac_stage_r <= new_max_frac;
      if (write_hit(i_wr, STEP_SUBNS)) step_subns_stage_r <= new_step_subns[15:0];
      if (write_hit(i_wr, STEP_NS)) step_ns_stage_r <= new_step_ns;
      if (write_hit(i_wr, STEP_SEC_LO)) step_sec_lo_stage_r <= new_step_sec_lo;
      if (write_hit(i_wr, SET_SUBNS)) set_subns_stage_r <= new_set_subns[15:0];
      if (write_hit(i_wr, SET_NS)) set_ns_stage_r <= new_set_ns;
      if (write_hit(i_wr, SET_SEC_LO)) set_sec_lo_stage_r <= new_set_sec_lo;
      if (write_hit(i_wr, SLEW_AMT_LO)) slew_lo_stage_r <= new_slew_lo;
      if (write_hit(i_wr, UTC_PENDING)) utc_pending_stage_r <= new_utc_pending[15:0];
      if (write_hit(i_wr, UTC_APPLY_SEC_LO)) utc_apply_lo_stage_r <= new_utc_apply_lo;
    end
  end

  // Commits on the highest-addressed word of each group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addend_r <= ADDEND_NOMINAL;
      addend_wr_r <= 1'b0;
      addend_min_r <= ADDEND_MIN_DEFAULT;
      addend_max_r <= ADDEND_MAX_DEFAULT;
      clamp_wr_r <= 1'b0;
      step_sec_r <= '0;
      step_ns_r <= '0;
      step_subns_r <= '0;
      step_wr_r <= 1'b0;
      set_time_r <= '0;
      set_wr_r <= 1'b0;
      slew_amt_r <= '0;
      slew_wr_r <= 1'b0;
      slew_rate_r <= SLEW_RATE_DEFAULT;
      utc_pending_r <= '0;
      utc_apply_sec_r <= '0;
      utc_wr_r <= 1'b0;
      snap_req_r <= 1'b0;
    end else begin
      addend_wr_r <= write_hit(i_wr, ADDEND_NS);
      clamp_wr_r <= write_hit(i_wr, ADDEND_MAX_NS);
      step_wr_r <= write_hit(i_wr, STEP_SEC_HI);
      set_wr_r <= write_hit(i_wr, SET_SEC_HI);
      slew_wr_r <= write_hit(i_wr, SLEW_AMT_HI);
      utc_wr_r <= write_hit(i_wr, UTC_APPLY_SEC_HI);
      snap_req_r <= write_hit(i_wr, TOD_CTRL) && ones[0];

      if (write_hit(i_wr, ADDEND_NS)) begin
        addend_r <= {new_addend_ns[7:0], addend_frac_stage_r};
      end
      if (write_hit(i_wr, ADDEND_MAX_NS)) begin
        addend_min_r <= {min_ns_stage_r, min_frac_stage_r};
        addend_max_r <= {new_max_ns[7:0], max_frac_stage_r};
      end
      if (write_hit(i_wr, STEP_SEC_HI)) begin
        step_sec_r <= {new_step_sec_hi[15:0], step_sec_lo_stage_r};
        step_ns_r <= step_ns_stage_r;
        step_subns_r <= step_subns_stage_r;
      end
      if (write_hit(i_wr, SET_SEC_HI)) begin
        set_time_r.sec <= {new_set_sec_hi[15:0], set_sec_lo_stage_r};
        set_time_r.ns <= set_ns_stage_r;
        set_time_r.subns <= set_subns_stage_r;
      end
      if (write_hit(i_wr, SLEW_AMT_HI)) begin
        slew_amt_r <= {new_slew_hi, slew_lo_stage_r};
      end
      if (write_hit(i_wr, SLEW_RATE)) begin
        slew_rate_r <= new_slew_rate;
      end
      if (write_hit(i_wr, UTC_APPLY_SEC_HI)) begin
        utc_pending_r   <= utc_pending_stage_r;
        utc_apply_sec_r <= {new_utc_apply_hi[15:0], utc_apply_lo_stage_r};
      end
    end
  end

  // Configuration outputs
  always_comb begin
    o_tod_cfg.addend = addend_r;
    o_tod_cfg.addend_wr = addend_wr_r;
    o_tod_cfg.addend_min = addend_min_r;
    o_tod_cfg.addend_max = addend_max_r;
    o_tod_cfg.clamp_wr = clamp_wr_r;
    o_tod_cfg.step_sec = step_sec_r;
    o_tod_cfg.step_ns = step_ns_r;
    o_tod_cfg.step_subns = step_subns_r;
    o_tod_cfg.step_wr = step_wr_r;
    o_tod_cfg.set_time = set_time_r;
    o_tod_cfg.set_wr = set_wr_r;
    o_tod_cfg.slew_amt = slew_amt_r;
    o_tod_cfg.slew_wr = slew_wr_r;
    o_tod_cfg.slew_rate = slew_rate_r;
    o_tod_cfg.utc_pending = utc_pending_r;
    o_tod_cfg.utc_apply_sec = utc_apply_sec_r;
    o_tod_cfg.utc_wr = utc_wr_r;
    o_tod_cfg.snap_req = snap_req_r;
  end

  // Read decode
  csr_word_t rd_word;
  csr_word_t rd_data_r;

  always_comb begin
    rd_word = '0;
    case (i_rd.addr[CSR_ADDR_W-1:2])
      TIME_NS[CSR_ADDR_W-1:2]:          rd_word = tod_r.now.ns;
      TIME_SEC_LO[CSR_ADDR_W-1:2]:      rd_word = latch_sec_r[31:0];
      TIME_SEC_HI[CSR_ADDR_W-1:2]:      rd_word = {16'h0, latch_sec_r[47:32]};
      TIME_SUBNS[CSR_ADDR_W-1:2]:       rd_word = {12'h0, latch_epoch_r, latch_subns_r};
      TIME_UTC_SEC_LO[CSR_ADDR_W-1:2]:  rd_word = latch_utc_sec_r[31:0];
      TIME_UTC_SEC_HI[CSR_ADDR_W-1:2]:  rd_word = {16'h0, latch_utc_sec_r[47:32]};
      ADDEND_FRAC[CSR_ADDR_W-1:2]:      rd_word = addend_r[31:0];
      ADDEND_NS[CSR_ADDR_W-1:2]:        rd_word = {24'h0, addend_r[39:32]};
      ADDEND_MIN_FRAC[CSR_ADDR_W-1:2]:  rd_word = addend_min_r[31:0];
      ADDEND_MIN_NS[CSR_ADDR_W-1:2]:    rd_word = {24'h0, addend_min_r[39:32]};
      ADDEND_MAX_FRAC[CSR_ADDR_W-1:2]:  rd_word = addend_max_r[31:0];
      ADDEND_MAX_NS[CSR_ADDR_W-1:2]:    rd_word = {24'h0, addend_max_r[39:32]};
      STEP_SUBNS[CSR_ADDR_W-1:2]:       rd_word = {16'h0, step_subns_r};
      STEP_NS[CSR_ADDR_W-1:2]:          rd_word = step_ns_r;
      STEP_SEC_LO[CSR_ADDR_W-1:2]:      rd_word = step_sec_r[31:0];
      STEP_SEC_HI[CSR_ADDR_W-1:2]:      rd_word = {16'h0, step_sec_r[47:32]};
      SET_SUBNS[CSR_ADDR_W-1:2]:        rd_word = {16'h0, set_time_r.subns};
      SET_NS[CSR_ADDR_W-1:2]:           rd_word = set_time_r.ns;
      SET_SEC_LO[CSR_ADDR_W-1:2]:       rd_word = set_time_r.sec[31:0];
      SET_SEC_HI[CSR_ADDR_W-1:2]:       rd_word = {16'h0, set_time_r.sec[47:32]};
      SLEW_AMT_LO[CSR_ADDR_W-1:2]:      rd_word = slew_amt_r[31:0];
      SLEW_AMT_HI[CSR_ADDR_W-1:2]:      rd_word = slew_amt_r[63:32];
      SLEW_RATE[CSR_ADDR_W-1:2]:        rd_word = slew_rate_r;
      SLEW_REMAIN_LO[CSR_ADDR_W-1:2]:   rd_word = i_tod_sts.slew_remain[31:0];
      SLEW_REMAIN_HI[CSR_ADDR_W-1:2]:   rd_word = i_tod_sts.slew_remain[63:32];
      UTC_OFFSET[CSR_ADDR_W-1:2]:       rd_word = csr_word_t'(32'(i_tod_sts.utc_offset));
      UTC_PENDING[CSR_ADDR_W-1:2]:      rd_word = {{16{utc_pending_r[15]}}, utc_pending_r};
      UTC_APPLY_SEC_LO[CSR_ADDR_W-1:2]: rd_word = utc_apply_sec_r[31:0];
      UTC_APPLY_SEC_HI[CSR_ADDR_W-1:2]: rd_word = {16'h0, utc_apply_sec_r[47:32]};
      TOD_STATUS[CSR_ADDR_W-1:2]: begin
        rd_word = {
          23'h0,
          i_tod_sts.snap_valid,
          tod_r.epoch,
          2'b00,
          i_tod_sts.utc_pending,
          i_tod_sts.slew_active
        };
      end
      SNAP_NS[CSR_ADDR_W-1:2]:          rd_word = i_tod_sts.snap_time.ns;
      SNAP_SEC_LO[CSR_ADDR_W-1:2]:      rd_word = i_tod_sts.snap_time.sec[31:0];
      SNAP_SEC_HI[CSR_ADDR_W-1:2]:      rd_word = {16'h0, i_tod_sts.snap_time.sec[47:32]};
      SNAP_SUBNS[CSR_ADDR_W-1:2]: begin
        rd_word = {12'h0, i_tod_sts.snap_epoch, i_tod_sts.snap_time.subns};
      end
      SNAP_UTC_SEC_LO[CSR_ADDR_W-1:2]:  rd_word = i_tod_sts.snap_utc_sec[31:0];
      SNAP_UTC_SEC_HI[CSR_ADDR_W-1:2]:  rd_word = {16'h0, i_tod_sts.snap_utc_sec[47:32]};
      CNT_STEP[CSR_ADDR_W-1:2]:         rd_word = i_tod_sts.cnt_step;
      CNT_SET[CSR_ADDR_W-1:2]:          rd_word = i_tod_sts.cnt_set;
      CNT_STEP_REFUSED[CSR_ADDR_W-1:2]: rd_word = i_tod_sts.cnt_refused;
      CNT_ADDEND_CLAMP[CSR_ADDR_W-1:2]: rd_word = i_tod_sts.cnt_clamp;
      ADDEND_CUR_FRAC[CSR_ADDR_W-1:2]:  rd_word = i_tod_sts.addend[31:0];
      ADDEND_CUR_NS[CSR_ADDR_W-1:2]:    rd_word = {24'h0, i_tod_sts.addend[39:32]};
      default:                          rd_word = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_rd.en) begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;

  // Bus fields the register block has no use for
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_fields = ^{
      tod_r.sec_edge,
      tod_r.stepped,
      i_tod_sts.evt_refused,
      i_tod_sts.evt_snap,
      i_tod_sts.addend_min,
      i_tod_sts.addend_max,
      i_tod_sts.evt_servo_taken,
      i_tod_sts.evt_servo_refused,
      ones[31:1],
      new_min_ns[31:8],
      new_addend_ns[31:8],
      new_max_ns[31:8],
      new_step_subns[31:16],
      new_step_sec_hi[31:16],
      new_set_subns[31:16],
      new_set_sec_hi[31:16],
      new_utc_pending[31:16],
      new_utc_apply_hi[31:16]
  };

`ifndef SYNTHESIS
  // Command pulses last one cycle
  a_pulses_single :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (addend_wr_r || clamp_wr_r || step_wr_r || set_wr_r || slew_wr_r || utc_wr_r || snap_req_r)
      |=> !(addend_wr_r || clamp_wr_r || step_wr_r || set_wr_r || slew_wr_r || utc_wr_r || snap_req_r));

  // A group's value changes only on its commit. The change that reset itself makes is left out by
  // asking for i_rst_n high in the cycle before.
  a_addend_commit_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      addend_r
  ) |-> addend_wr_r);
  a_step_commit_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      {step_sec_r, step_ns_r, step_subns_r}
  ) |-> step_wr_r);
  a_set_commit_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      set_time_r
  ) |-> set_wr_r);
  a_clamp_commit_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      {addend_min_r, addend_max_r}
  ) |-> clamp_wr_r);
`endif

endmodule
