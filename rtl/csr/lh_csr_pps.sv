// Pulse per second and event capture registers.
// Reading EVT_NS latches the FIFO head for the other EVT_* words, and reading EVT_SUBNS pops the latched entry.
// LAST_SEC_LO latches LAST_SEC_HI the same way.
module lh_csr_pps
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_pps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    output pps_cfg_t o_cfg,
    input  pps_sts_t i_sts
);

  // Addresses
  localparam logic [CSR_ADDR_W-1:0] PPS_CTRL = CSR_PPS_BASE + 16'h000;
  localparam logic [CSR_ADDR_W-1:0] PPS_LEAD = CSR_PPS_BASE + 16'h004;
  localparam logic [CSR_ADDR_W-1:0] PPS_WIDTH = CSR_PPS_BASE + 16'h008;
  localparam logic [CSR_ADDR_W-1:0] PPS_STATUS = CSR_PPS_BASE + 16'h00C;
  localparam logic [CSR_ADDR_W-1:0] PPS_LAST_SEC_LO = CSR_PPS_BASE + 16'h010;
  localparam logic [CSR_ADDR_W-1:0] PPS_LAST_SEC_HI = CSR_PPS_BASE + 16'h014;
  localparam logic [CSR_ADDR_W-1:0] PPS_EVT_NS = CSR_PPS_BASE + 16'h020;
  localparam logic [CSR_ADDR_W-1:0] PPS_EVT_SEC_LO = CSR_PPS_BASE + 16'h024;
  localparam logic [CSR_ADDR_W-1:0] PPS_EVT_SEC_HI = CSR_PPS_BASE + 16'h028;
  localparam logic [CSR_ADDR_W-1:0] PPS_EVT_SUBNS = CSR_PPS_BASE + 16'h02C;
  localparam logic [CSR_ADDR_W-1:0] PPS_CNT_PULSES = CSR_PPS_BASE + 16'h030;
  localparam logic [CSR_ADDR_W-1:0] PPS_CNT_EVENTS = CSR_PPS_BASE + 16'h034;
  localparam logic [CSR_ADDR_W-1:0] PPS_CNT_OVERFLOW = CSR_PPS_BASE + 16'h038;

  // 100 ms at 3.0 ns
  localparam logic [PPS_WIDTH_W-1:0] WIDTH_DEFAULT = 32'd33_333_333;

  // Control
  logic [2:0] ctrl_r;
  logic [PPS_LEAD_W-1:0] lead_r;
  logic [PPS_WIDTH_W-1:0] width_r;
  logic pop_r;
  csr_word_t new_ctrl;
  csr_word_t new_lead;
  csr_word_t new_width;

  // Read latches
  logic [15:0] last_sec_hi_r;
  logic evt_valid_r;
  logic [47:0] evt_sec_r;
  logic [15:0] evt_subns_r;
  logic [3:0] evt_epoch_r;
  logic read_evt_ns;
  logic read_evt_subns;

  assign new_ctrl  = merge_bytes(csr_word_t'(ctrl_r), i_wr.data, i_wr.strb);
  assign new_lead  = merge_bytes(csr_word_t'(lead_r), i_wr.data, i_wr.strb);
  assign new_width = merge_bytes(width_r, i_wr.data, i_wr.strb);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r  <= '0;
      lead_r  <= '0;
      width_r <= WIDTH_DEFAULT;
    end else begin
      if (write_hit(i_wr, PPS_CTRL)) ctrl_r <= new_ctrl[2:0];
      if (write_hit(i_wr, PPS_LEAD)) lead_r <= new_lead[PPS_LEAD_W-1:0];
      if (write_hit(i_wr, PPS_WIDTH)) width_r <= new_width;
    end
  end

  // Latches and the pop, which goes out only for an entry the latch holds
  assign read_evt_ns = i_rd.en && i_rd.addr[CSR_ADDR_W-1:2] == PPS_EVT_NS[CSR_ADDR_W-1:2];
  assign read_evt_subns = i_rd.en && i_rd.addr[CSR_ADDR_W-1:2] == PPS_EVT_SUBNS[CSR_ADDR_W-1:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_sec_hi_r <= '0;
      evt_valid_r   <= 1'b0;
      evt_sec_r     <= '0;
      evt_subns_r   <= '0;
      evt_epoch_r   <= '0;
      pop_r         <= 1'b0;
    end else begin
      if (i_rd.en && i_rd.addr[CSR_ADDR_W-1:2] == PPS_LAST_SEC_LO[CSR_ADDR_W-1:2]) begin
        last_sec_hi_r <= i_sts.last_sec[47:32];
      end
      pop_r <= read_evt_subns && evt_valid_r;
      if (read_evt_ns) begin
        evt_valid_r <= i_sts.evt_valid;
        evt_sec_r   <= i_sts.evt_time.sec;
        evt_subns_r <= i_sts.evt_time.subns;
        evt_epoch_r <= i_sts.evt_epoch;
      end else if (read_evt_subns) begin
        evt_valid_r <= 1'b0;
      end
    end
  end

  always_comb begin
    o_cfg            = '0;
    o_cfg.enable     = ctrl_r[0];
    o_cfg.lock_gate  = ctrl_r[1];
    o_cfg.evt_enable = ctrl_r[2];
    o_cfg.lead       = lead_r;
    o_cfg.width      = width_r;
    o_cfg.evt_pop    = pop_r;
  end

  // Read decode
  csr_word_t rd_word;
  csr_word_t rd_data_r;

  always_comb begin
    rd_word = '0;
    case (i_rd.addr[CSR_ADDR_W-1:2])
      PPS_CTRL[CSR_ADDR_W-1:2]:         rd_word = csr_word_t'(ctrl_r);
      PPS_LEAD[CSR_ADDR_W-1:2]:         rd_word = csr_word_t'(lead_r);
      PPS_WIDTH[CSR_ADDR_W-1:2]:        rd_word = width_r;
      PPS_STATUS[CSR_ADDR_W-1:2]: begin
        rd_word = {19'h0, i_sts.evt_level, 5'h0, i_sts.evt_valid, i_sts.locked, i_sts.pulse};
      end
      PPS_LAST_SEC_LO[CSR_ADDR_W-1:2]:  rd_word = i_sts.last_sec[31:0];
      PPS_LAST_SEC_HI[CSR_ADDR_W-1:2]:  rd_word = {16'h0, last_sec_hi_r};
      PPS_EVT_NS[CSR_ADDR_W-1:2]:       rd_word = i_sts.evt_time.ns;
      PPS_EVT_SEC_LO[CSR_ADDR_W-1:2]:   rd_word = evt_sec_r[31:0];
      PPS_EVT_SEC_HI[CSR_ADDR_W-1:2]:   rd_word = {16'h0, evt_sec_r[47:32]};
      PPS_EVT_SUBNS[CSR_ADDR_W-1:2]:    rd_word = {evt_valid_r, 11'h0, evt_epoch_r, evt_subns_r};
      PPS_CNT_PULSES[CSR_ADDR_W-1:2]:   rd_word = i_sts.cnt_pulses;
      PPS_CNT_EVENTS[CSR_ADDR_W-1:2]:   rd_word = i_sts.cnt_events;
      PPS_CNT_OVERFLOW[CSR_ADDR_W-1:2]: rd_word = i_sts.cnt_overflow;
      default:                          rd_word = '0;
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

  // Event pulses go to the interrupt logic, and the upper write bits have no register
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_fields = ^{i_sts.evt_event, i_sts.evt_overflow, new_ctrl[31:3], new_lead[31:PPS_LEAD_W]};

`ifndef SYNTHESIS
  // The pop lasts one cycle and follows a read of the last event word
  a_pop_single :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) pop_r |=> !pop_r);
  a_pop_from_read :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) pop_r |-> $past(read_evt_subns));
`endif

endmodule
