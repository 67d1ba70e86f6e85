// Delay_Req frame image for lh_ts_tx.
// The frame registers are copied when a request is taken, and the image is the whole frame built from that copy,
// byte 0 in the low bits. Both checksums are summed from the copy and the request's sequenceId and
// originTimestamp, so register writes after the request reach only the next frame. o_ready comes a fixed number
// of cycles after i_start, once the UDP sum is through.
module lh_ts_tx_frame
  import lh_pkg::*;
  import lh_tstx_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // The latency and timeout fields belong to the sideband side
    /* verilator lint_off UNUSEDSIGNAL */
    input  tstx_cfg_t                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               i_load,
    input  logic                               i_start,
    input  logic      [         PTP_SEQ_W-1:0] i_seq,
    input  logic      [                  47:0] i_origin_sec,
    input  logic      [                  31:0] i_origin_ns,
    output logic                               o_ready,
    output logic      [TSTX_FRAME_BYTES*8-1:0] o_image,
    output logic      [                   2:0] o_beats,
    output logic      [            KEEP_W-1:0] o_last_keep
);

  localparam int FRAME_BYTES = TSTX_FRAME_BYTES;
  localparam int MAC_BYTES = 12;
  localparam int BODY_BYTES = FRAME_BYTES - MAC_BYTES;
  localparam int TAG_BYTES = 4;
  localparam int PTP_BYTES = 44;
  localparam int IP4_BYTES = 20;
  localparam int IP6_BYTES = 40;
  localparam int UDP_BYTES = 8;
  localparam int MIN_FRAME_BYTES = 60;
  localparam int BEAT_BYTES = KEEP_W;

  localparam logic [15:0] ETH_PTP = 16'h88F7;
  localparam logic [15:0] ETH_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_IPV6 = 16'h86DD;
  localparam logic [15:0] ETH_VLAN = 16'h8100;
  localparam logic [7:0] IP_UDP = 8'd17;
  localparam logic [15:0] UDP_LENGTH = 16'(UDP_BYTES + PTP_BYTES);
  localparam logic [15:0] IP4_LENGTH = 16'(IP4_BYTES + UDP_BYTES + PTP_BYTES);
  localparam logic [15:0] IP4_DONT_FRAGMENT = 16'h4000;

  // PTP header words that no register touches
  localparam logic [7:0] PTP_TYPE_BYTE = {4'h0, PTP_DELAY_REQ};
  localparam logic [7:0] PTP_VERSION_BYTE = 8'h02;
  localparam logic [15:0] PTP_LENGTH = 16'(PTP_BYTES);
  localparam logic [7:0] PTP_CONTROL = 8'h01;
  localparam logic [7:0] PTP_LOG_INTERVAL = 8'h7F;

  // Checksum sources, in 16-bit words
  localparam int IP4_TERMS = 7;
  localparam int COPY_TERMS = 24;
  localparam int REQUEST_TERMS = 6;
  localparam int UDP_TERMS = COPY_TERMS + REQUEST_TERMS;
  localparam int UDP_LATENCY = $clog2(UDP_TERMS) + 2;

  // Constant part of the IPv6 UDP checksum: the pseudo-header length and next header, the UDP destination port
  // and length, and the fixed PTP header words
  localparam logic [19:0] STATIC_CONST_WIDE = 20'(UDP_LENGTH) + 20'(IP_UDP) + 20'(PTP_EVENT_PORT) +
      20'(UDP_LENGTH) + 20'({PTP_TYPE_BYTE, PTP_VERSION_BYTE}) + 20'(PTP_LENGTH) +
      20'({PTP_CONTROL, PTP_LOG_INTERVAL});
  localparam logic [15:0] STATIC_CONST = STATIC_CONST_WIDE[15:0] + 16'(STATIC_CONST_WIDE[19:16]);

  // The copy and the request values show from the cycle of i_start, and the UDP sum of that cycle's words is
  // out UDP_LATENCY cycles later. The IPv4 sum is shorter.
  localparam int SUM_WAIT = UDP_LATENCY - 1;
  localparam int WAIT_W = $clog2(SUM_WAIT + 1);

  // Register copy of the fields that shape the frame
  typedef struct packed {
    logic [1:0]           transport;
    logic                 vlan_en;
    logic [2:0]           vlan_pcp;
    logic [11:0]          vlan_vid;
    logic [47:0]          dst_mac;
    logic [47:0]          src_mac;
    logic [31:0]          src_ip4;
    logic [31:0]          dst_ip4;
    logic [127:0]         src_ip6;
    logic [127:0]         dst_ip6;
    logic [5:0]           dscp;
    logic [7:0]           hop_limit;
    logic [15:0]          udp_src_port;
    logic [PORT_ID_W-1:0] own_port;
    logic [7:0]           domain;
  } frame_cfg_t;

  frame_cfg_t                           cfg_in;
  frame_cfg_t                           cfg_r;
  logic       [       WAIT_W-1:0]       wait_r;

  // Checksums
  logic       [    IP4_TERMS-1:0][15:0] ip4_words;
  logic       [    UDP_TERMS-1:0][15:0] udp_words;
  logic       [             15:0]       ip4_sum;
  logic       [             15:0]       udp_sum;
  logic       [             15:0]       ip4_csum;
  logic       [             15:0]       udp_csum;

  // Frame fields, most significant byte first
  logic       [  PTP_BYTES*8-1:0]       ptp_msg;
  logic       [  IP4_BYTES*8-1:0]       ip4_hdr;
  logic       [  IP6_BYTES*8-1:0]       ip6_hdr;
  logic       [  UDP_BYTES*8-1:0]       udp4_hdr;
  logic       [  UDP_BYTES*8-1:0]       udp6_hdr;
  logic       [ BODY_BYTES*8-1:0]       body;
  logic       [FRAME_BYTES*8-1:0]       frame_be;
  logic       [             15:0]       vlan_tci;
  logic                                 is_ip4;
  logic                                 is_ip6;

  // Frame register copy, taken with the request
  always_comb begin
    cfg_in.transport = i_cfg.transport;
    cfg_in.vlan_en = i_cfg.vlan_en;
    cfg_in.vlan_pcp = i_cfg.vlan_pcp;
    cfg_in.vlan_vid = i_cfg.vlan_vid;
    cfg_in.dst_mac = i_cfg.dst_mac;
    cfg_in.src_mac = i_cfg.src_mac;
    cfg_in.src_ip4 = i_cfg.src_ip4;
    cfg_in.dst_ip4 = i_cfg.dst_ip4;
    cfg_in.src_ip6 = i_cfg.src_ip6;
    cfg_in.dst_ip6 = i_cfg.dst_ip6;
    cfg_in.dscp = i_cfg.dscp;
    cfg_in.hop_limit = i_cfg.hop_limit;
    cfg_in.udp_src_port = i_cfg.udp_src_port;
    cfg_in.own_port = i_cfg.own_port;
    cfg_in.domain = i_cfg.domain;
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      cfg_r <= cfg_in;
    end
  end

  // Sum wait
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      wait_r <= WAIT_W'(SUM_WAIT);
    end else if (wait_r != '0) begin
      wait_r <= wait_r - 1'b1;
    end
  end

  // The copy changes in the cycle of i_start, one cycle before the wait count is loaded
  assign o_ready = wait_r == '0 && !i_start;

  // IPv4 header checksum
  assign ip4_words[0] = {4'h4, 4'h5, cfg_r.dscp, 2'b00};
  assign ip4_words[1] = IP4_LENGTH + IP4_DONT_FRAGMENT;
  assign ip4_words[2] = {cfg_r.hop_limit, IP_UDP};
  assign ip4_words[3] = cfg_r.src_ip4[31:16];
  assign ip4_words[4] = cfg_r.src_ip4[15:0];
  assign ip4_words[5] = cfg_r.dst_ip4[31:16];
  assign ip4_words[6] = cfg_r.dst_ip4[15:0];

  lh_ts_tx_csum #(
      .N_TERMS(IP4_TERMS)
  ) u_ip4_sum (
      .i_clk  (i_clk),
      .i_words(ip4_words),
      .o_sum  (ip4_sum)
  );

  // IPv6 UDP checksum: addresses, port identity, domain, UDP source port, sequenceId and originTimestamp
  always_comb begin
    for (int word = 0; word < 8; word++) begin
      udp_words[word]   = cfg_r.src_ip6[word*16+:16];
      udp_words[8+word] = cfg_r.dst_ip6[word*16+:16];
    end
    for (int word = 0; word < PORT_ID_W / 16; word++) begin
      udp_words[16+word] = cfg_r.own_port[word*16+:16];
    end
    udp_words[21] = {cfg_r.domain, 8'h00};
    udp_words[22] = cfg_r.udp_src_port;
    udp_words[23] = STATIC_CONST;
    udp_words[24] = i_seq;
    udp_words[25] = i_origin_sec[47:32];
    udp_words[26] = i_origin_sec[31:16];
    udp_words[27] = i_origin_sec[15:0];
    udp_words[28] = i_origin_ns[31:16];
    udp_words[29] = i_origin_ns[15:0];
  end

  lh_ts_tx_csum #(
      .N_TERMS(UDP_TERMS)
  ) u_udp_sum (
      .i_clk  (i_clk),
      .i_words(udp_words),
      .o_sum  (udp_sum)
  );

  // A computed UDP checksum of zero goes out as all ones, because zero means no checksum
  assign ip4_csum = ~ip4_sum;
  assign udp_csum = (udp_sum == 16'hFFFF) ? 16'hFFFF : ~udp_sum;

  // Frame fields
  assign vlan_tci = {cfg_r.vlan_pcp, 1'b0, cfg_r.vlan_vid};
  assign is_ip4 = cfg_r.transport == TSTX_IPV4;
  assign is_ip6 = cfg_r.transport == TSTX_IPV6;

  assign ptp_msg = {
    PTP_TYPE_BYTE,
    PTP_VERSION_BYTE,
    PTP_LENGTH,
    cfg_r.domain,
    8'h00,
    16'h0000,
    64'h0,
    32'h0,
    cfg_r.own_port,
    i_seq,
    PTP_CONTROL,
    PTP_LOG_INTERVAL,
    i_origin_sec,
    i_origin_ns
  };

  assign ip4_hdr = {
    4'h4,
    4'h5,
    cfg_r.dscp,
    2'b00,
    IP4_LENGTH,
    16'h0000,
    IP4_DONT_FRAGMENT,
    cfg_r.hop_limit,
    IP_UDP,
    ip4_csum,
    cfg_r.src_ip4,
    cfg_r.dst_ip4
  };

  assign ip6_hdr = {
    4'h6,
    cfg_r.dscp,
    2'b00,
    20'h0,
    UDP_LENGTH,
    IP_UDP,
    cfg_r.hop_limit,
    cfg_r.src_ip6,
    cfg_r.dst_ip6
  };

  assign udp4_hdr = {cfg_r.udp_src_port, PTP_EVENT_PORT, UDP_LENGTH, 16'h0000};
  assign udp6_hdr = {cfg_r.udp_src_port, PTP_EVENT_PORT, UDP_LENGTH, udp_csum};

  // Everything after the MAC addresses, left-aligned, with zeros behind it as the padding
  always_comb begin
    if (is_ip4) begin
      body = {
        ETH_IPV4,
        ip4_hdr,
        udp4_hdr,
        ptp_msg,
        {(BODY_BYTES - 2 - IP4_BYTES - UDP_BYTES - PTP_BYTES) {8'h00}}
      };
    end else if (is_ip6) begin
      body = {
        ETH_IPV6,
        ip6_hdr,
        udp6_hdr,
        ptp_msg,
        {(BODY_BYTES - 2 - IP6_BYTES - UDP_BYTES - PTP_BYTES) {8'h00}}
      };
    end else begin
      body = {ETH_PTP, ptp_msg, {(BODY_BYTES - 2 - PTP_BYTES) {8'h00}}};
    end
  end

  // The tag goes in front of the EtherType, and the longest body still fits behind it
  always_comb begin
    if (cfg_r.vlan_en) begin
      frame_be = {
        cfg_r.dst_mac,
        cfg_r.src_mac,
        ETH_VLAN,
        vlan_tci,
        body[BODY_BYTES*8-1-:(BODY_BYTES-TAG_BYTES)*8]
      };
    end else begin
      frame_be = {cfg_r.dst_mac, cfg_r.src_mac, body};
    end
  end

  // Byte 0 goes to the low lane
  always_comb begin
    for (int index = 0; index < FRAME_BYTES; index++) begin
      o_image[index*8+:8] = frame_be[(FRAME_BYTES-1-index)*8+:8];
    end
  end

  // Length and last beat
  localparam int L2_BYTES = MAC_BYTES + 2 + PTP_BYTES;
  localparam int IP4_FRAME_BYTES = MAC_BYTES + 2 + IP4_BYTES + UDP_BYTES + PTP_BYTES;
  localparam int IP6_FRAME_BYTES = MAC_BYTES + 2 + IP6_BYTES + UDP_BYTES + PTP_BYTES;

  function automatic int padded(input int bytes);
    return (bytes < MIN_FRAME_BYTES) ? MIN_FRAME_BYTES : bytes;
  endfunction

  function automatic logic [2:0] beats_of(input int bytes);
    return 3'((padded(bytes) + BEAT_BYTES - 1) / BEAT_BYTES);
  endfunction

  function automatic logic [KEEP_W-1:0] keep_of(input int bytes);
    return KEEP_W'((2 ** (((padded(bytes) - 1) % BEAT_BYTES) + 1)) - 1);
  endfunction

  always_comb begin
    case ({
      is_ip6, is_ip4, cfg_r.vlan_en
    })
      3'b010: begin
        o_beats = beats_of(IP4_FRAME_BYTES);
        o_last_keep = keep_of(IP4_FRAME_BYTES);
      end
      3'b011: begin
        o_beats = beats_of(IP4_FRAME_BYTES + TAG_BYTES);
        o_last_keep = keep_of(IP4_FRAME_BYTES + TAG_BYTES);
      end
      3'b100: begin
        o_beats = beats_of(IP6_FRAME_BYTES);
        o_last_keep = keep_of(IP6_FRAME_BYTES);
      end
      3'b101: begin
        o_beats = beats_of(IP6_FRAME_BYTES + TAG_BYTES);
        o_last_keep = keep_of(IP6_FRAME_BYTES + TAG_BYTES);
      end
      3'b001: begin
        o_beats = beats_of(L2_BYTES + TAG_BYTES);
        o_last_keep = keep_of(L2_BYTES + TAG_BYTES);
      end
      default: begin
        o_beats = beats_of(L2_BYTES);
        o_last_keep = keep_of(L2_BYTES);
      end
    endcase
  end

`ifndef SYNTHESIS
  // Checksums recomputed from the image
  localparam int IP_OFFSET = MAC_BYTES + 2;

  logic [31:0] check_total;
  logic [15:0] ip4_check;
  logic [15:0] udp6_check;

  function automatic logic [31:0] image_words(input logic [FRAME_BYTES*8-1:0] image,
                                              input int first, input int bytes);
    logic [31:0] total;
    total = '0;
    for (int index = first; index < first + bytes; index += 2) begin
      total = total + {16'h0, image[index*8+:8], image[(index+1)*8+:8]};
    end
    return total;
  endfunction

  function automatic logic [15:0] fold(input logic [31:0] total);
    logic [31:0] folded;
    folded = {16'h0, total[15:0]} + {16'h0, total[31:16]};
    folded = {16'h0, folded[15:0]} + {16'h0, folded[31:16]};
    return folded[15:0];
  endfunction

  always_comb begin
    ip4_check = fold(image_words(o_image, IP_OFFSET + (cfg_r.vlan_en ? TAG_BYTES : 0), IP4_BYTES));
    check_total = image_words(o_image, IP_OFFSET + (cfg_r.vlan_en ? TAG_BYTES : 0) + 8, 32) +
        image_words(o_image, IP_OFFSET + (cfg_r.vlan_en ? TAG_BYTES : 0) + IP6_BYTES,
                    UDP_BYTES + PTP_BYTES) + 32'(UDP_LENGTH) + 32'(IP_UDP);
    udp6_check = fold(check_total);
  end

  // A ready image holds checksums that verify
  a_ip4_checksum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready && is_ip4 |-> ip4_check == 16'hFFFF);
  a_udp6_checksum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready && is_ip6 |-> udp6_check == 16'hFFFF);

  // The image is ready a fixed time after the request
  a_ready_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (!o_ready) [* (SUM_WAIT + 1)] ##1 o_ready);
`endif

endmodule
