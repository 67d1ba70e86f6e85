// Servo registers.
// Settings are plain read-write words. Each 64-bit status value is read as a low and a high word, and reading
// the low word latches the high word, so the pair always belongs together.
module lh_csr_servo
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_servo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    output servo_cfg_t o_cfg,
    input  servo_sts_t i_sts
);

  // Addresses
  localparam logic [CSR_ADDR_W-1:0] CTRL = CSR_SERVO_BASE + 16'h000;
  localparam logic [CSR_ADDR_W-1:0] KP_ACQ = CSR_SERVO_BASE + 16'h004;
  localparam logic [CSR_ADDR_W-1:0] KI_ACQ = CSR_SERVO_BASE + 16'h008;
  localparam logic [CSR_ADDR_W-1:0] KP_TRK = CSR_SERVO_BASE + 16'h00C;
  localparam logic [CSR_ADDR_W-1:0] KI_TRK = CSR_SERVO_BASE + 16'h010;
  localparam logic [CSR_ADDR_W-1:0] FILTER = CSR_SERVO_BASE + 16'h014;
  localparam logic [CSR_ADDR_W-1:0] STEP_THRESH = CSR_SERVO_BASE + 16'h018;
  localparam logic [CSR_ADDR_W-1:0] LOCK_WINDOW = CSR_SERVO_BASE + 16'h01C;
  localparam logic [CSR_ADDR_W-1:0] LOCK_COUNT = CSR_SERVO_BASE + 16'h020;
  localparam logic [CSR_ADDR_W-1:0] OUTLIER = CSR_SERVO_BASE + 16'h024;
  localparam logic [CSR_ADDR_W-1:0] OUTLIER_FLOOR = CSR_SERVO_BASE + 16'h028;
  localparam logic [CSR_ADDR_W-1:0] HOLDOVER_TIMEOUT = CSR_SERVO_BASE + 16'h02C;
  localparam logic [CSR_ADDR_W-1:0] STATUS = CSR_SERVO_BASE + 16'h040;
  localparam logic [CSR_ADDR_W-1:0] OFFSET_LO = CSR_SERVO_BASE + 16'h044;
  localparam logic [CSR_ADDR_W-1:0] OFFSET_HI = CSR_SERVO_BASE + 16'h048;
  localparam logic [CSR_ADDR_W-1:0] DELAY_LO = CSR_SERVO_BASE + 16'h04C;
  localparam logic [CSR_ADDR_W-1:0] DELAY_HI = CSR_SERVO_BASE + 16'h050;
  localparam logic [CSR_ADDR_W-1:0] FREQ_FRAC = CSR_SERVO_BASE + 16'h054;
  localparam logic [CSR_ADDR_W-1:0] FREQ_NS = CSR_SERVO_BASE + 16'h058;
  localparam logic [CSR_ADDR_W-1:0] FBASE_LO = CSR_SERVO_BASE + 16'h05C;
  localparam logic [CSR_ADDR_W-1:0] FBASE_HI = CSR_SERVO_BASE + 16'h060;
  localparam logic [CSR_ADDR_W-1:0] FAVG_LO = CSR_SERVO_BASE + 16'h064;
  localparam logic [CSR_ADDR_W-1:0] FAVG_HI = CSR_SERVO_BASE + 16'h068;
  localparam logic [CSR_ADDR_W-1:0] CNT_UPDATE = CSR_SERVO_BASE + 16'h080;
  localparam logic [CSR_ADDR_W-1:0] CNT_DROP_EPOCH = CSR_SERVO_BASE + 16'h084;
  localparam logic [CSR_ADDR_W-1:0] CNT_DROP_INTERVAL = CSR_SERVO_BASE + 16'h088;
  localparam logic [CSR_ADDR_W-1:0] CNT_DROP_BUSY = CSR_SERVO_BASE + 16'h08C;
  localparam logic [CSR_ADDR_W-1:0] CNT_FREQ_SKIP = CSR_SERVO_BASE + 16'h090;
  localparam logic [CSR_ADDR_W-1:0] CNT_OUTLIER = CSR_SERVO_BASE + 16'h094;
  localparam logic [CSR_ADDR_W-1:0] CNT_CLAMP = CSR_SERVO_BASE + 16'h098;
  localparam logic [CSR_ADDR_W-1:0] CNT_STEP = CSR_SERVO_BASE + 16'h09C;
  localparam logic [CSR_ADDR_W-1:0] CNT_STEP_REFUSED = CSR_SERVO_BASE + 16'h0A0;
  localparam logic [CSR_ADDR_W-1:0] CNT_EXTERN_STEP = CSR_SERVO_BASE + 16'h0A4;
  localparam logic [CSR_ADDR_W-1:0] CNT_HOLDOVER = CSR_SERVO_BASE + 16'h0A8;

  localparam int WORD_W = CSR_ADDR_W - 2;

  // Reset values
  localparam logic [15:0] KP_ACQ_RESET = 16'h6000;
  localparam logic [15:0] KI_ACQ_RESET = 16'h1000;
  localparam logic [15:0] KP_TRK_RESET = 16'h0C00;
  localparam logic [15:0] KI_TRK_RESET = 16'h0060;
  localparam logic [3:0] DELAY_SHIFT_RESET = 4'd4;
  localparam logic [3:0] FAVG_SHIFT_RESET = 4'd4;
  localparam logic [31:0] STEP_THRESH_RESET = 32'd1000;
  localparam logic [31:0] LOCK_WINDOW_RESET = 32'd30;
  localparam logic [7:0] LOCK_COUNT_RESET = 8'd32;
  localparam logic [7:0] OUTLIER_MULT_RESET = 8'h40;
  localparam logic [7:0] OUTLIER_MAX_RESET = 8'd4;
  localparam logic [31:0] OUTLIER_FLOOR_RESET = 32'd50;

  servo_cfg_t cfg_r;

  function automatic logic hit(input logic [CSR_ADDR_W-1:0] addr);
    return write_hit(i_wr, addr);
  endfunction

  // Merged write data per register
  csr_word_t new_ctrl;
  csr_word_t new_kp_acq;
  csr_word_t new_ki_acq;
  csr_word_t new_kp_trk;
  csr_word_t new_ki_trk;
  csr_word_t new_filter;
  csr_word_t new_lock_count;
  csr_word_t new_outlier;

  assign new_ctrl = merge_bytes(csr_word_t'(cfg_r.enable), i_wr.data, i_wr.strb);
  assign new_kp_acq = merge_bytes(csr_word_t'(cfg_r.kp_acq), i_wr.data, i_wr.strb);
  assign new_ki_acq = merge_bytes(csr_word_t'(cfg_r.ki_acq), i_wr.data, i_wr.strb);
  assign new_kp_trk = merge_bytes(csr_word_t'(cfg_r.kp_trk), i_wr.data, i_wr.strb);
  assign new_ki_trk = merge_bytes(csr_word_t'(cfg_r.ki_trk), i_wr.data, i_wr.strb);
  assign new_filter = merge_bytes(
      {20'h0, cfg_r.favg_shift, 4'h0, cfg_r.delay_shift}, i_wr.data, i_wr.strb
  );
  assign new_lock_count = merge_bytes(csr_word_t'(cfg_r.lock_count), i_wr.data, i_wr.strb);
  assign new_outlier = merge_bytes(
      {16'h0, cfg_r.outlier_max, cfg_r.outlier_mult}, i_wr.data, i_wr.strb
  );

  // Settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r.enable <= 1'b0;
      cfg_r.kp_acq <= KP_ACQ_RESET;
      cfg_r.ki_acq <= KI_ACQ_RESET;
      cfg_r.kp_trk <= KP_TRK_RESET;
      cfg_r.ki_trk <= KI_TRK_RESET;
      cfg_r.delay_shift <= DELAY_SHIFT_RESET;
      cfg_r.favg_shift <= FAVG_SHIFT_RESET;
      cfg_r.step_thresh <= STEP_THRESH_RESET;
      cfg_r.lock_window <= LOCK_WINDOW_RESET;
      cfg_r.lock_count <= LOCK_COUNT_RESET;
      cfg_r.outlier_mult <= OUTLIER_MULT_RESET;
      cfg_r.outlier_floor <= OUTLIER_FLOOR_RESET;
      cfg_r.outlier_max <= OUTLIER_MAX_RESET;
      cfg_r.holdover_timeout <= '0;
    end else begin
      if (hit(CTRL)) cfg_r.enable <= new_ctrl[0];
      if (hit(KP_ACQ)) cfg_r.kp_acq <= new_kp_acq[15:0];
      if (hit(KI_ACQ)) cfg_r.ki_acq <= new_ki_acq[15:0];
      if (hit(KP_TRK)) cfg_r.kp_trk <= new_kp_trk[15:0];
      if (hit(KI_TRK)) cfg_r.ki_trk <= new_ki_trk[15:0];
      if (hit(FILTER)) begin
        cfg_r.delay_shift <= new_filter[3:0];
        cfg_r.favg_shift  <= new_filter[11:8];
      end
      if (hit(STEP_THRESH))
        cfg_r.step_thresh <= merge_bytes(cfg_r.step_thresh, i_wr.data, i_wr.strb);
      if (hit(LOCK_WINDOW))
        cfg_r.lock_window <= merge_bytes(cfg_r.lock_window, i_wr.data, i_wr.strb);
      if (hit(LOCK_COUNT)) cfg_r.lock_count <= new_lock_count[7:0];
      if (hit(OUTLIER)) begin
        cfg_r.outlier_mult <= new_outlier[7:0];
        cfg_r.outlier_max  <= new_outlier[15:8];
      end
      if (hit(OUTLIER_FLOOR))
        cfg_r.outlier_floor <= merge_bytes(cfg_r.outlier_floor, i_wr.data, i_wr.strb);
      if (hit(HOLDOVER_TIMEOUT)) begin
        cfg_r.holdover_timeout <= merge_bytes(cfg_r.holdover_timeout, i_wr.data, i_wr.strb);
      end
    end
  end

  assign o_cfg = cfg_r;

  // High words latched by reading the low word
  logic [WORD_W-1:0] rd_word_addr;
  logic [31:0] offset_hi_r;
  logic [31:0] delay_hi_r;
  logic [7:0] freq_ns_r;
  logic [31:0] fbase_hi_r;
  logic [31:0] favg_hi_r;

  assign rd_word_addr = i_rd.addr[CSR_ADDR_W-1:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      // High words of the servo's own reset state, so that each pair reads its reset value
      offset_hi_r <= '0;
      delay_hi_r  <= '0;
      freq_ns_r   <= ADDEND_NOMINAL[39:32];
      fbase_hi_r  <= 32'(ADDEND_NOMINAL[39:16]);
      favg_hi_r   <= 32'(ADDEND_NOMINAL[39:16]);
    end else if (i_rd.en) begin
      if (rd_word_addr == OFFSET_LO[CSR_ADDR_W-1:2]) offset_hi_r <= i_sts.last_offset[63:32];
      if (rd_word_addr == DELAY_LO[CSR_ADDR_W-1:2]) delay_hi_r <= i_sts.delay[63:32];
      if (rd_word_addr == FREQ_FRAC[CSR_ADDR_W-1:2]) freq_ns_r <= i_sts.freq[39:32];
      if (rd_word_addr == FBASE_LO[CSR_ADDR_W-1:2]) fbase_hi_r <= i_sts.fbase[63:32];
      if (rd_word_addr == FAVG_LO[CSR_ADDR_W-1:2]) favg_hi_r <= i_sts.favg[63:32];
    end
  end

  // Read decode
  csr_word_t rd_word;
  csr_word_t rd_data_r;

  always_comb begin
    rd_word = '0;
    case (rd_word_addr)
      CTRL[CSR_ADDR_W-1:2]: rd_word = csr_word_t'(cfg_r.enable);
      KP_ACQ[CSR_ADDR_W-1:2]: rd_word = csr_word_t'(cfg_r.kp_acq);
      KI_ACQ[CSR_ADDR_W-1:2]: rd_word = csr_word_t'(cfg_r.ki_acq);
      KP_TRK[CSR_ADDR_W-1:2]: rd_word = csr_word_t'(cfg_r.kp_trk);
      KI_TRK[CSR_ADDR_W-1:2]: rd_word = csr_word_t'(cfg_r.ki_trk);
      FILTER[CSR_ADDR_W-1:2]: rd_word = {20'h0, cfg_r.favg_shift, 4'h0, cfg_r.delay_shift};
      STEP_THRESH[CSR_ADDR_W-1:2]: rd_word = cfg_r.step_thresh;
      LOCK_WINDOW[CSR_ADDR_W-1:2]: rd_word = cfg_r.lock_window;
      LOCK_COUNT[CSR_ADDR_W-1:2]: rd_word = csr_word_t'(cfg_r.lock_count);
      OUTLIER[CSR_ADDR_W-1:2]: rd_word = {16'h0, cfg_r.outlier_max, cfg_r.outlier_mult};
      OUTLIER_FLOOR[CSR_ADDR_W-1:2]: rd_word = cfg_r.outlier_floor;
      HOLDOVER_TIMEOUT[CSR_ADDR_W-1:2]: rd_word = cfg_r.holdover_timeout;
      STATUS[CSR_ADDR_W-1:2]: begin
        rd_word = {
          23'h0,
          i_sts.link_wait,
          i_sts.step_wait,
          i_sts.delay_valid,
          i_sts.holdover,
          i_sts.locked,
          1'b0,
          i_sts.state
        };
      end
      OFFSET_LO[CSR_ADDR_W-1:2]: rd_word = i_sts.last_offset[31:0];
      OFFSET_HI[CSR_ADDR_W-1:2]: rd_word = offset_hi_r;
      DELAY_LO[CSR_ADDR_W-1:2]: rd_word = i_sts.delay[31:0];
      DELAY_HI[CSR_ADDR_W-1:2]: rd_word = delay_hi_r;
      FREQ_FRAC[CSR_ADDR_W-1:2]: rd_word = i_sts.freq[31:0];
      FREQ_NS[CSR_ADDR_W-1:2]: rd_word = csr_word_t'(freq_ns_r);
      FBASE_LO[CSR_ADDR_W-1:2]: rd_word = i_sts.fbase[31:0];
      FBASE_HI[CSR_ADDR_W-1:2]: rd_word = fbase_hi_r;
      FAVG_LO[CSR_ADDR_W-1:2]: rd_word = i_sts.favg[31:0];
      FAVG_HI[CSR_ADDR_W-1:2]: rd_word = favg_hi_r;
      CNT_UPDATE[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_update;
      CNT_DROP_EPOCH[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_drop_epoch;
      CNT_DROP_INTERVAL[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_drop_interval;
      CNT_DROP_BUSY[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_drop_busy;
      CNT_FREQ_SKIP[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_freq_skip;
      CNT_OUTLIER[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_outlier;
      CNT_CLAMP[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_clamp;
      CNT_STEP[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_step;
      CNT_STEP_REFUSED[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_step_refused;
      CNT_EXTERN_STEP[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_extern_step;
      CNT_HOLDOVER[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_holdover;
      default: rd_word = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_r <= '0;
    end else if (i_rd.en) begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;

  // Status the registers do not show: event pulses go to the interrupt logic, the link delay counts to the peer
  // delay group, the rest to the testbench
  // verilator lint_off UNUSEDSIGNAL
  logic unused_status;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_status = ^{
      i_sts.integ,
      i_sts.dev,
      i_sts.evt_holdover,
      i_sts.evt_step,
      i_sts.evt_lock,
      i_sts.upd_valid,
      i_sts.upd_offset,
      i_sts.upd_freq,
      i_sts.cnt_link,
      i_sts.cnt_link_drop,
      new_ctrl[31:1],
      new_kp_acq[31:16],
      new_ki_acq[31:16],
      new_kp_trk[31:16],
      new_ki_trk[31:16],
      new_filter[31:12],
      new_filter[7:4],
      new_lock_count[31:8],
      new_outlier[31:16]
  };

`ifndef SYNTHESIS
  // Settings change only by a register write, apart from reset in the cycle before
  a_cfg_write_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      cfg_r
  ) |-> $past(
      i_wr.en
  ));
`endif

endmodule
