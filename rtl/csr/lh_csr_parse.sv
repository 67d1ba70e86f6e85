// PTP parser registers
module lh_csr_parse
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_parse_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    output parse_cfg_t o_cfg,
    input  parse_sts_t i_sts
);

  // Word offsets
  localparam logic [4:0] CTRL = 5'h00;
  localparam logic [4:0] CNT_FRAMES = 5'h01;
  localparam logic [4:0] CNT_SYNC = 5'h02;
  localparam logic [4:0] CNT_FOLLOW_UP = 5'h03;
  localparam logic [4:0] CNT_DELAY_RESP = 5'h04;
  localparam logic [4:0] CNT_MAC_ERR = 5'h05;
  localparam logic [4:0] CNT_TRUNCATED = 5'h06;
  localparam logic [4:0] CNT_VERSION = 5'h07;
  localparam logic [4:0] CNT_BAD_NS = 5'h08;
  localparam logic [4:0] CNT_FRAGMENT = 5'h09;
  localparam logic [4:0] CNT_IPV6_EXT = 5'h0A;
  localparam logic [4:0] CNT_NON_PTP = 5'h0B;
  localparam logic [4:0] CNT_ANNOUNCE = 5'h0C;
  localparam logic [4:0] CNT_SIGNALING = 5'h0D;
  localparam logic [4:0] CNT_MANAGEMENT = 5'h0E;
  localparam logic [4:0] CNT_PDELAY = 5'h0F;
  localparam logic [4:0] CNT_OTHER_TYPE = 5'h10;

  localparam int CTRL_L2_EN = 0;
  localparam int CTRL_IPV4_EN = 1;
  localparam int CTRL_IPV6_EN = 2;
  localparam int CTRL_W = 3;
  localparam logic [CTRL_W-1:0] CTRL_DEFAULT = '1;

  // Address fields: block in bits 15:7, word in 6:2
  logic wr_block;
  logic [4:0] wr_word;
  logic [CTRL_W-1:0] ctrl_r;
  csr_word_t ctrl_word;

  assign wr_block  = i_wr.en && i_wr.addr[CSR_ADDR_W-1:7] == CSR_PARSE_BASE[CSR_ADDR_W-1:7];
  assign wr_word   = i_wr.addr[6:2];
  assign ctrl_word = merge_bytes(csr_word_t'(ctrl_r), i_wr.data, i_wr.strb);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= CTRL_DEFAULT;
    end else if (wr_block && wr_word == CTRL) begin
      ctrl_r <= ctrl_word[CTRL_W-1:0];
    end
  end

  always_comb begin
    o_cfg.l2_en   = ctrl_r[CTRL_L2_EN];
    o_cfg.ipv4_en = ctrl_r[CTRL_IPV4_EN];
    o_cfg.ipv6_en = ctrl_r[CTRL_IPV6_EN];
  end

  // Read decode
  logic rd_block;
  csr_word_t rd_word;
  csr_word_t rd_data_r;

  assign rd_block = i_rd.addr[CSR_ADDR_W-1:7] == CSR_PARSE_BASE[CSR_ADDR_W-1:7];

  always_comb begin
    rd_word = '0;
    if (rd_block) begin
      case (i_rd.addr[6:2])
        CTRL:           rd_word = csr_word_t'(ctrl_r);
        CNT_FRAMES:     rd_word = i_sts.cnt_frames;
        CNT_SYNC:       rd_word = i_sts.cnt_sync;
        CNT_FOLLOW_UP:  rd_word = i_sts.cnt_follow_up;
        CNT_DELAY_RESP: rd_word = i_sts.cnt_delay_resp;
        CNT_MAC_ERR:    rd_word = i_sts.cnt_mac_err;
        CNT_TRUNCATED:  rd_word = i_sts.cnt_truncated;
        CNT_VERSION:    rd_word = i_sts.cnt_version;
        CNT_BAD_NS:     rd_word = i_sts.cnt_bad_ns;
        CNT_FRAGMENT:   rd_word = i_sts.cnt_fragment;
        CNT_IPV6_EXT:   rd_word = i_sts.cnt_ipv6_ext;
        CNT_NON_PTP:    rd_word = i_sts.cnt_non_ptp;
        CNT_ANNOUNCE:   rd_word = i_sts.cnt_announce;
        CNT_SIGNALING:  rd_word = i_sts.cnt_signaling;
        CNT_MANAGEMENT: rd_word = i_sts.cnt_management;
        CNT_PDELAY:     rd_word = i_sts.cnt_pdelay;
        CNT_OTHER_TYPE: rd_word = i_sts.cnt_other_type;
        default:        rd_word = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_r <= '0;
    end else if (i_rd.en) begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;

  // The drop pulse goes to the interrupt logic
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_bits = ^{ctrl_word[31:CTRL_W], i_sts.evt_drop};

`ifndef SYNTHESIS
  // Only a write changes the enables, apart from reset in the cycle before
  a_ctrl_write_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      ctrl_r
  ) |-> $past(
      wr_block && wr_word == CTRL
  ));
`endif

endmodule
