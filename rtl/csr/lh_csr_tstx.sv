// Timing transmitter registers.
// The MAC addresses, IPv6 addresses and clockIdentity are multi-word groups: their lower words are staged and
// the highest-addressed word commits the whole value, so the transmitter never sees half of an address or
// identity. Every word reads back the value in force, not the staged one.
module lh_csr_tstx
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_tstx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    output tstx_cfg_t o_cfg,
    input  tstx_sts_t i_sts
);

  // Addresses
  localparam logic [CSR_ADDR_W-1:0] CTRL = CSR_TSTX_BASE + 16'h000;
  localparam logic [CSR_ADDR_W-1:0] VLAN_TCI = CSR_TSTX_BASE + 16'h004;
  localparam logic [CSR_ADDR_W-1:0] DST_MAC_LO = CSR_TSTX_BASE + 16'h008;
  localparam logic [CSR_ADDR_W-1:0] DST_MAC_HI = CSR_TSTX_BASE + 16'h00C;
  localparam logic [CSR_ADDR_W-1:0] SRC_MAC_LO = CSR_TSTX_BASE + 16'h010;
  localparam logic [CSR_ADDR_W-1:0] SRC_MAC_HI = CSR_TSTX_BASE + 16'h014;
  localparam logic [CSR_ADDR_W-1:0] SRC_IP4 = CSR_TSTX_BASE + 16'h018;
  localparam logic [CSR_ADDR_W-1:0] DST_IP4 = CSR_TSTX_BASE + 16'h01C;
  localparam logic [CSR_ADDR_W-1:0] SRC_IP6_0 = CSR_TSTX_BASE + 16'h020;
  localparam logic [CSR_ADDR_W-1:0] DST_IP6_0 = CSR_TSTX_BASE + 16'h030;
  localparam logic [CSR_ADDR_W-1:0] IP_TRAFFIC = CSR_TSTX_BASE + 16'h040;
  localparam logic [CSR_ADDR_W-1:0] UDP_SRC_PORT = CSR_TSTX_BASE + 16'h044;
  localparam logic [CSR_ADDR_W-1:0] CLOCK_ID_LO = CSR_TSTX_BASE + 16'h048;
  localparam logic [CSR_ADDR_W-1:0] CLOCK_ID_HI = CSR_TSTX_BASE + 16'h04C;
  localparam logic [CSR_ADDR_W-1:0] PORT_NUMBER = CSR_TSTX_BASE + 16'h050;
  localparam logic [CSR_ADDR_W-1:0] DOMAIN = CSR_TSTX_BASE + 16'h054;
  localparam logic [CSR_ADDR_W-1:0] TX_LATENCY = CSR_TSTX_BASE + 16'h058;
  localparam logic [CSR_ADDR_W-1:0] TIMEOUT = CSR_TSTX_BASE + 16'h05C;
  localparam logic [CSR_ADDR_W-1:0] STATUS = CSR_TSTX_BASE + 16'h060;
  localparam logic [CSR_ADDR_W-1:0] CNT_REQUESTS = CSR_TSTX_BASE + 16'h064;
  localparam logic [CSR_ADDR_W-1:0] CNT_FRAMES = CSR_TSTX_BASE + 16'h068;
  localparam logic [CSR_ADDR_W-1:0] CNT_SIDEBANDS = CSR_TSTX_BASE + 16'h06C;
  localparam logic [CSR_ADDR_W-1:0] CNT_ABANDONED = CSR_TSTX_BASE + 16'h070;
  localparam logic [CSR_ADDR_W-1:0] CNT_REFUSED = CSR_TSTX_BASE + 16'h074;
  localparam logic [CSR_ADDR_W-1:0] CNT_STRAY = CSR_TSTX_BASE + 16'h078;

  localparam int IP6_WORDS = 4;
  localparam int GROUP_LSB = 7;

  // Reset values: the PTP multicast destinations, TTL 1, the event port and port number 1
  localparam logic [47:0] DST_MAC_RESET = 48'h011B_1900_0000;
  localparam logic [31:0] DST_IP4_RESET = 32'hE000_0181;
  localparam logic [127:0] DST_IP6_RESET = 128'hFF0E_0000_0000_0000_0000_0000_0000_0181;
  localparam logic [7:0] HOP_LIMIT_RESET = 8'd1;
  localparam logic [15:0] PORT_NUMBER_RESET = 16'd1;
  localparam logic [31:0] TIMEOUT_RESET = 32'd33_333;

  // Values in force
  logic [1:0] transport_r;
  logic vlan_en_r;
  logic [2:0] vlan_pcp_r;
  logic [11:0] vlan_vid_r;
  logic [47:0] dst_mac_r;
  logic [47:0] src_mac_r;
  logic [31:0] src_ip4_r;
  logic [31:0] dst_ip4_r;
  logic [127:0] src_ip6_r;
  logic [127:0] dst_ip6_r;
  logic [5:0] dscp_r;
  logic [7:0] hop_limit_r;
  logic [15:0] udp_src_port_r;
  logic [63:0] clock_id_r;
  logic [15:0] port_number_r;
  logic [7:0] domain_r;
  logic [31:0] tx_latency_r;
  logic [31:0] timeout_r;

  // Staging of the lower words
  logic [31:0] dst_mac_stage_r;
  logic [31:0] src_mac_stage_r;
  logic [IP6_WORDS-2:0][31:0] src_ip6_stage_r;
  logic [IP6_WORDS-2:0][31:0] dst_ip6_stage_r;
  logic [31:0] clock_id_stage_r;

  // Write data merged with the word it replaces. Narrow registers take only their field bits.
  // verilator lint_off UNUSEDSIGNAL
  csr_word_t new_ctrl;
  csr_word_t new_vlan;
  csr_word_t new_dst_mac_lo;
  csr_word_t new_dst_mac_hi;
  csr_word_t new_src_mac_lo;
  csr_word_t new_src_mac_hi;
  csr_word_t new_src_ip4;
  csr_word_t new_dst_ip4;
  csr_word_t new_traffic;
  csr_word_t new_udp_port;
  csr_word_t new_clock_id_lo;
  csr_word_t new_clock_id_hi;
  csr_word_t new_port_number;
  csr_word_t new_domain;
  csr_word_t new_tx_latency;
  csr_word_t new_timeout;
  // verilator lint_on UNUSEDSIGNAL
  logic [IP6_WORDS-1:0] src_ip6_hit;
  logic [IP6_WORDS-1:0] dst_ip6_hit;
  logic [IP6_WORDS-1:0][31:0] new_src_ip6;
  logic [IP6_WORDS-1:0][31:0] new_dst_ip6;

  assign new_ctrl = merge_bytes({27'h0, vlan_en_r, 2'b00, transport_r}, i_wr.data, i_wr.strb);
  assign new_vlan = merge_bytes({16'h0, vlan_pcp_r, 1'b0, vlan_vid_r}, i_wr.data, i_wr.strb);
  assign new_dst_mac_lo = merge_bytes(dst_mac_stage_r, i_wr.data, i_wr.strb);
  assign new_dst_mac_hi = merge_bytes({16'h0, dst_mac_r[47:32]}, i_wr.data, i_wr.strb);
  assign new_src_mac_lo = merge_bytes(src_mac_stage_r, i_wr.data, i_wr.strb);
  assign new_src_mac_hi = merge_bytes({16'h0, src_mac_r[47:32]}, i_wr.data, i_wr.strb);
  assign new_src_ip4 = merge_bytes(src_ip4_r, i_wr.data, i_wr.strb);
  assign new_dst_ip4 = merge_bytes(dst_ip4_r, i_wr.data, i_wr.strb);
  assign new_traffic = merge_bytes({16'h0, hop_limit_r, 2'b00, dscp_r}, i_wr.data, i_wr.strb);
  assign new_udp_port = merge_bytes({16'h0, udp_src_port_r}, i_wr.data, i_wr.strb);
  assign new_clock_id_lo = merge_bytes(clock_id_stage_r, i_wr.data, i_wr.strb);
  assign new_clock_id_hi = merge_bytes(clock_id_r[63:32], i_wr.data, i_wr.strb);
  assign new_port_number = merge_bytes({16'h0, port_number_r}, i_wr.data, i_wr.strb);
  assign new_domain = merge_bytes({24'h0, domain_r}, i_wr.data, i_wr.strb);
  assign new_tx_latency = merge_bytes(tx_latency_r, i_wr.data, i_wr.strb);
  assign new_timeout = merge_bytes(timeout_r, i_wr.data, i_wr.strb);

  always_comb begin
    for (int word = 0; word < IP6_WORDS; word++) begin
      src_ip6_hit[word] = write_hit(i_wr, SRC_IP6_0 + CSR_ADDR_W'(4 * word));
      dst_ip6_hit[word] = write_hit(i_wr, DST_IP6_0 + CSR_ADDR_W'(4 * word));
    end
    for (int word = 0; word < IP6_WORDS - 1; word++) begin
      new_src_ip6[word] = merge_bytes(src_ip6_stage_r[word], i_wr.data, i_wr.strb);
      new_dst_ip6[word] = merge_bytes(dst_ip6_stage_r[word], i_wr.data, i_wr.strb);
    end
    new_src_ip6[IP6_WORDS-1] = merge_bytes(src_ip6_r[127:96], i_wr.data, i_wr.strb);
    new_dst_ip6[IP6_WORDS-1] = merge_bytes(dst_ip6_r[127:96], i_wr.data, i_wr.strb);
  end

  // Staging registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dst_mac_stage_r  <= DST_MAC_RESET[31:0];
      src_mac_stage_r  <= '0;
      src_ip6_stage_r  <= '0;
      dst_ip6_stage_r  <= DST_IP6_RESET[95:0];
      clock_id_stage_r <= '0;
    end else begin
      if (write_hit(i_wr, DST_MAC_LO)) dst_mac_stage_r <= new_dst_mac_lo;
      if (write_hit(i_wr, SRC_MAC_LO)) src_mac_stage_r <= new_src_mac_lo;
      if (write_hit(i_wr, CLOCK_ID_LO)) clock_id_stage_r <= new_clock_id_lo;
      for (int word = 0; word < IP6_WORDS - 1; word++) begin
        if (src_ip6_hit[word]) src_ip6_stage_r[word] <= new_src_ip6[word];
        if (dst_ip6_hit[word]) dst_ip6_stage_r[word] <= new_dst_ip6[word];
      end
    end
  end

  // Single words, and the groups on their highest word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transport_r <= TSTX_L2;
      vlan_en_r <= 1'b0;
      vlan_pcp_r <= '0;
      vlan_vid_r <= '0;
      dst_mac_r <= DST_MAC_RESET;
      src_mac_r <= '0;
      src_ip4_r <= '0;
      dst_ip4_r <= DST_IP4_RESET;
      src_ip6_r <= '0;
      dst_ip6_r <= DST_IP6_RESET;
      dscp_r <= '0;
      hop_limit_r <= HOP_LIMIT_RESET;
      udp_src_port_r <= PTP_EVENT_PORT;
      clock_id_r <= '0;
      port_number_r <= PORT_NUMBER_RESET;
      domain_r <= '0;
      tx_latency_r <= '0;
      timeout_r <= TIMEOUT_RESET;
    end else begin
      if (write_hit(i_wr, CTRL)) begin
        transport_r <= new_ctrl[1:0];
        vlan_en_r   <= new_ctrl[4];
      end
      if (write_hit(i_wr, VLAN_TCI)) begin
        vlan_pcp_r <= new_vlan[15:13];
        vlan_vid_r <= new_vlan[11:0];
      end
      if (write_hit(i_wr, DST_MAC_HI)) dst_mac_r <= {new_dst_mac_hi[15:0], dst_mac_stage_r};
      if (write_hit(i_wr, SRC_MAC_HI)) src_mac_r <= {new_src_mac_hi[15:0], src_mac_stage_r};
      if (write_hit(i_wr, SRC_IP4)) src_ip4_r <= new_src_ip4;
      if (write_hit(i_wr, DST_IP4)) dst_ip4_r <= new_dst_ip4;
      if (src_ip6_hit[IP6_WORDS-1]) src_ip6_r <= {new_src_ip6[IP6_WORDS-1], src_ip6_stage_r};
      if (dst_ip6_hit[IP6_WORDS-1]) dst_ip6_r <= {new_dst_ip6[IP6_WORDS-1], dst_ip6_stage_r};
      if (write_hit(i_wr, IP_TRAFFIC)) begin
        dscp_r <= new_traffic[5:0];
        hop_limit_r <= new_traffic[15:8];
      end
      if (write_hit(i_wr, UDP_SRC_PORT)) udp_src_port_r <= new_udp_port[15:0];
      if (write_hit(i_wr, CLOCK_ID_HI)) clock_id_r <= {new_clock_id_hi, clock_id_stage_r};
      if (write_hit(i_wr, PORT_NUMBER)) port_number_r <= new_port_number[15:0];
      if (write_hit(i_wr, DOMAIN)) domain_r <= new_domain[7:0];
      if (write_hit(i_wr, TX_LATENCY)) tx_latency_r <= new_tx_latency;
      if (write_hit(i_wr, TIMEOUT)) timeout_r <= new_timeout;
    end
  end

  // Configuration outputs
  always_comb begin
    o_cfg.transport = transport_r;
    o_cfg.vlan_en = vlan_en_r;
    o_cfg.vlan_pcp = vlan_pcp_r;
    o_cfg.vlan_vid = vlan_vid_r;
    o_cfg.dst_mac = dst_mac_r;
    o_cfg.src_mac = src_mac_r;
    o_cfg.src_ip4 = src_ip4_r;
    o_cfg.dst_ip4 = dst_ip4_r;
    o_cfg.src_ip6 = src_ip6_r;
    o_cfg.dst_ip6 = dst_ip6_r;
    o_cfg.dscp = dscp_r;
    o_cfg.hop_limit = hop_limit_r;
    o_cfg.udp_src_port = udp_src_port_r;
    o_cfg.own_port = {clock_id_r, port_number_r};
    o_cfg.domain = domain_r;
    o_cfg.tx_latency = tx_latency_r;
    o_cfg.timeout = timeout_r;
  end

  // Read decode
  logic in_group;
  csr_word_t rd_word;
  csr_word_t rd_data_r;

  assign in_group = i_rd.addr[CSR_ADDR_W-1:GROUP_LSB] == CSR_TSTX_BASE[CSR_ADDR_W-1:GROUP_LSB];

  always_comb begin
    rd_word = '0;
    if (in_group) begin
      case (i_rd.addr[GROUP_LSB-1:2])
        CTRL[GROUP_LSB-1:2]:             rd_word = {27'h0, vlan_en_r, 2'b00, transport_r};
        VLAN_TCI[GROUP_LSB-1:2]:         rd_word = {16'h0, vlan_pcp_r, 1'b0, vlan_vid_r};
        DST_MAC_LO[GROUP_LSB-1:2]:       rd_word = dst_mac_r[31:0];
        DST_MAC_HI[GROUP_LSB-1:2]:       rd_word = {16'h0, dst_mac_r[47:32]};
        SRC_MAC_LO[GROUP_LSB-1:2]:       rd_word = src_mac_r[31:0];
        SRC_MAC_HI[GROUP_LSB-1:2]:       rd_word = {16'h0, src_mac_r[47:32]};
        SRC_IP4[GROUP_LSB-1:2]:          rd_word = src_ip4_r;
        DST_IP4[GROUP_LSB-1:2]:          rd_word = dst_ip4_r;
        SRC_IP6_0[GROUP_LSB-1:2]:        rd_word = src_ip6_r[31:0];
        SRC_IP6_0[GROUP_LSB-1:2] + 5'd1: rd_word = src_ip6_r[63:32];
        SRC_IP6_0[GROUP_LSB-1:2] + 5'd2: rd_word = src_ip6_r[95:64];
        SRC_IP6_0[GROUP_LSB-1:2] + 5'd3: rd_word = src_ip6_r[127:96];
        DST_IP6_0[GROUP_LSB-1:2]:        rd_word = dst_ip6_r[31:0];
        DST_IP6_0[GROUP_LSB-1:2] + 5'd1: rd_word = dst_ip6_r[63:32];
        DST_IP6_0[GROUP_LSB-1:2] + 5'd2: rd_word = dst_ip6_r[95:64];
        DST_IP6_0[GROUP_LSB-1:2] + 5'd3: rd_word = dst_ip6_r[127:96];
        IP_TRAFFIC[GROUP_LSB-1:2]:       rd_word = {16'h0, hop_limit_r, 2'b00, dscp_r};
        UDP_SRC_PORT[GROUP_LSB-1:2]:     rd_word = {16'h0, udp_src_port_r};
        CLOCK_ID_LO[GROUP_LSB-1:2]:      rd_word = clock_id_r[31:0];
        CLOCK_ID_HI[GROUP_LSB-1:2]:      rd_word = clock_id_r[63:32];
        PORT_NUMBER[GROUP_LSB-1:2]:      rd_word = {16'h0, port_number_r};
        DOMAIN[GROUP_LSB-1:2]:           rd_word = {24'h0, domain_r};
        TX_LATENCY[GROUP_LSB-1:2]:       rd_word = tx_latency_r;
        TIMEOUT[GROUP_LSB-1:2]:          rd_word = timeout_r;
        STATUS[GROUP_LSB-1:2]:           rd_word = {i_sts.next_seq, 15'h0, i_sts.busy};
        CNT_REQUESTS[GROUP_LSB-1:2]:     rd_word = i_sts.cnt_requests;
        CNT_FRAMES[GROUP_LSB-1:2]:       rd_word = i_sts.cnt_frames;
        CNT_SIDEBANDS[GROUP_LSB-1:2]:    rd_word = i_sts.cnt_sidebands;
        CNT_ABANDONED[GROUP_LSB-1:2]:    rd_word = i_sts.cnt_abandoned;
        CNT_REFUSED[GROUP_LSB-1:2]:      rd_word = i_sts.cnt_refused;
        CNT_STRAY[GROUP_LSB-1:2]:        rd_word = i_sts.cnt_stray;
        default:                         rd_word = '0;
      endcase
    end
  end

  // Zero outside the group, so the top level can OR the read words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_r <= '0;
    end else if (i_rd.en) begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;

  // The abandon pulse goes to the interrupt logic, and the peer delay status to the peer delay group
  // verilator lint_off UNUSEDSIGNAL
  logic unused_event;
  logic unused_peer;
  assign unused_event = i_sts.evt_abandon;
  assign unused_peer = ^{
    i_sts.next_pd_seq,
    i_sts.cnt_pd_req_frames,
    i_sts.cnt_pd_resp_frames,
    i_sts.cnt_pd_fup_frames,
    i_sts.cnt_pd_abandoned
  };
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // Groups change only on their commit word
  logic dst_mac_commit;
  logic src_mac_commit;
  logic src_ip6_commit;
  logic dst_ip6_commit;
  logic clock_id_commit;

  assign dst_mac_commit  = write_hit(i_wr, DST_MAC_HI);
  assign src_mac_commit  = write_hit(i_wr, SRC_MAC_HI);
  assign src_ip6_commit  = src_ip6_hit[IP6_WORDS-1];
  assign dst_ip6_commit  = dst_ip6_hit[IP6_WORDS-1];
  assign clock_id_commit = write_hit(i_wr, CLOCK_ID_HI);

  a_dst_mac_commit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      dst_mac_r
  ) |-> $past(
      dst_mac_commit
  ));
  a_src_mac_commit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      src_mac_r
  ) |-> $past(
      src_mac_commit
  ));
  a_src_ip6_commit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      src_ip6_r
  ) |-> $past(
      src_ip6_commit
  ));
  a_dst_ip6_commit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      dst_ip6_r
  ) |-> $past(
      dst_ip6_commit
  ));
  a_clock_id_commit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      clock_id_r
  ) |-> $past(
      clock_id_commit
  ));
`endif

endmodule
