// Frame image of lh_ts_tx, for every message kind it sends.
// When a request is taken we copy the frame registers and the message fields, and the image is the whole frame
// built from these, byte 0 in the low bits. Peer delay frames take the link-local destinations in the copy, and a
// Follow_Up takes the copy of the last Pdelay_Resp, so both carry the same identity. Both checksums are summed
// from the copy, and o_ready comes a fixed number of cycles after i_start, once the UDP sum is through.
module lh_ts_tx_frame
  import lh_pkg::*;
  import lh_tstx_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // The latency and timeout fields belong to the sideband side
    /* verilator lint_off UNUSEDSIGNAL */
    input  tstx_cfg_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 i_load,
    input  tx_kind_e                             i_kind,
    input  logic        [                  47:0] i_own_sec,
    input  logic        [                  31:0] i_own_ns,
    // The sequenceIds of the answers go into the frame through i_seq
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_answer_t                           i_resp,
    input  tx_answer_t                           i_fup,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [                   7:0] i_log_interval,
    input  logic                                 i_start,
    input  logic        [         PTP_SEQ_W-1:0] i_seq,
    output logic                                 o_ready,
    output logic        [TSTX_FRAME_BYTES*8-1:0] o_image,
    output logic        [                   3:0] o_beats,
    output logic        [            KEEP_W-1:0] o_last_keep
);

  localparam int FRAME_BYTES = TSTX_FRAME_BYTES;
  localparam int MAC_BYTES = 12;
  localparam int BODY_BYTES = FRAME_BYTES - MAC_BYTES;
  localparam int TAG_BYTES = 4;
  localparam int DREQ_BYTES = 44;
  localparam int PDELAY_BYTES = 54;
  localparam int PTP_BYTES = PDELAY_BYTES;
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
  localparam logic [15:0] IP4_DONT_FRAGMENT = 16'h4000;

  // Lengths of the two message sizes
  localparam logic [15:0] DREQ_UDP_LENGTH = 16'(UDP_BYTES + DREQ_BYTES);
  localparam logic [15:0] PDELAY_UDP_LENGTH = 16'(UDP_BYTES + PDELAY_BYTES);
  localparam logic [15:0] DREQ_IP4_LENGTH = 16'(IP4_BYTES + UDP_BYTES + DREQ_BYTES);
  localparam logic [15:0] PDELAY_IP4_LENGTH = 16'(IP4_BYTES + UDP_BYTES + PDELAY_BYTES);

  // PTP header values of each kind
  localparam logic [7:0] PTP_VERSION_BYTE = 8'h02;
  localparam logic [7:0] DREQ_CONTROL = 8'h01;
  localparam logic [7:0] PDELAY_CONTROL = 8'h05;
  localparam logic [7:0] NO_INTERVAL = 8'h7F;
  localparam logic [15:0] TWO_STEP_FLAG = 16'h0200;

  // Checksum sources, in 16-bit words. The message fields are added in pairs when the request is taken, so the
  // UDP tree stays at 32 terms and the frame at its Delay_Req timing.
  localparam int IP4_TERMS = 7;
  localparam int COPY_TERMS = 23;
  localparam int FIELD_WORDS = 16;
  localparam int PAIR_TERMS = FIELD_WORDS / 2;
  localparam int PAIR_W = 17;
  localparam int UDP_TERMS = COPY_TERMS + 1 + PAIR_TERMS;
  localparam int UDP_LATENCY = $clog2(UDP_TERMS) + 2;

  // The copy and the request values show from the cycle of i_start, and the UDP sum of that cycle's words is
  // out UDP_LATENCY cycles later. The IPv4 sum is shorter.
  localparam int SUM_WAIT = UDP_LATENCY - 1;
  localparam int WAIT_W = $clog2(SUM_WAIT + 1);

  // UDP checksum words that are fixed for a kind: the pseudo-header length and next header, the UDP destination
  // port and length, and the PTP words that no register or request field touches. Each sum stays below 2^16.
  localparam logic [15:0] DREQ_FIXED = 16'(2 * (UDP_BYTES + DREQ_BYTES) + DREQ_BYTES) + 16'(IP_UDP) +
      PTP_EVENT_PORT + {4'h0, PTP_DELAY_REQ, PTP_VERSION_BYTE};
  localparam logic [15:0] PREQ_FIXED = 16'(2 * (UDP_BYTES + PDELAY_BYTES) + PDELAY_BYTES) + 16'(IP_UDP) +
      PTP_EVENT_PORT + {4'h0, PTP_PDELAY_REQ, PTP_VERSION_BYTE};
  localparam logic [15:0] RESP_FIXED = 16'(2 * (UDP_BYTES + PDELAY_BYTES) + PDELAY_BYTES) + 16'(IP_UDP) +
      PTP_EVENT_PORT + {4'h0, PTP_PDELAY_RESP, PTP_VERSION_BYTE} + TWO_STEP_FLAG;
  localparam logic [15:0] FUP_FIXED = 16'(2 * (UDP_BYTES + PDELAY_BYTES) + PDELAY_BYTES) + 16'(IP_UDP) +
      PTP_GENERAL_PORT + {4'h0, PTP_PDELAY_RESP_FU, PTP_VERSION_BYTE};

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

  // What a Follow_Up keeps of its Pdelay_Resp. The destinations are the fixed peer delay ones.
  typedef struct packed {
    logic [1:0]           transport;
    logic                 vlan_en;
    logic [2:0]           vlan_pcp;
    logic [11:0]          vlan_vid;
    logic [47:0]          src_mac;
    logic [31:0]          src_ip4;
    logic [127:0]         src_ip6;
    logic [5:0]           dscp;
    logic [15:0]          udp_src_port;
    logic [PORT_ID_W-1:0] own_port;
    logic [7:0]           domain;
  } answer_cfg_t;

  frame_cfg_t                                  cfg_in;
  frame_cfg_t                                  cfg_r;
  answer_cfg_t                                 answer_in;
  answer_cfg_t                                 answer_r;
  logic                                        peer_in;
  logic        [       WAIT_W-1:0]             wait_r;

  // Message fields
  tx_kind_e                                    kind_r;
  logic        [             47:0]             body_sec_r;
  logic        [             31:0]             body_ns_r;
  ival_t                                       correction_r;
  logic        [    PORT_ID_W-1:0]             req_port_r;
  logic        [              7:0]             log_r;
  logic        [   PAIR_TERMS-1:0][PAIR_W-1:0] dreq_pairs;
  logic        [   PAIR_TERMS-1:0][PAIR_W-1:0] preq_pairs;
  logic        [   PAIR_TERMS-1:0][PAIR_W-1:0] resp_pairs;
  logic        [   PAIR_TERMS-1:0][PAIR_W-1:0] fup_pairs;
  logic        [   PAIR_TERMS-1:0][PAIR_W-1:0] pair_r;

  // Header values of the frame in flight
  logic                                        peer;
  logic        [              7:0]             type_byte;
  logic        [             15:0]             ptp_length;
  logic        [             15:0]             flags;
  logic        [              7:0]             control;
  logic        [              7:0]             log_interval;
  logic        [             15:0]             udp_dst_port;
  logic        [             15:0]             udp_length;
  logic        [             15:0]             ip4_length;

  // Checksums
  logic        [    IP4_TERMS-1:0][      15:0] ip4_words;
  logic        [    UDP_TERMS-1:0][PAIR_W-1:0] udp_words;
  logic        [             15:0]             ip4_sum;
  logic        [             15:0]             udp_sum;
  logic        [             15:0]             ip4_csum;
  logic        [             15:0]             udp_csum;

  // Frame fields, most significant byte first
  logic        [  PTP_BYTES*8-1:0]             ptp_msg;
  logic        [  IP4_BYTES*8-1:0]             ip4_hdr;
  logic        [  IP6_BYTES*8-1:0]             ip6_hdr;
  logic        [  UDP_BYTES*8-1:0]             udp4_hdr;
  logic        [  UDP_BYTES*8-1:0]             udp6_hdr;
  logic        [ BODY_BYTES*8-1:0]             body;
  logic        [FRAME_BYTES*8-1:0]             frame_be;
  logic        [             15:0]             vlan_tci;
  logic                                        is_ip4;
  logic                                        is_ip6;

  // Frame register copy, loaded with the message fields below
  assign peer_in = i_kind != TX_DELAY_REQ;

  always_comb begin
    answer_in.transport = i_cfg.transport;
    answer_in.vlan_en = i_cfg.vlan_en;
    answer_in.vlan_pcp = i_cfg.vlan_pcp;
    answer_in.vlan_vid = i_cfg.vlan_vid;
    answer_in.src_mac = i_cfg.src_mac;
    answer_in.src_ip4 = i_cfg.src_ip4;
    answer_in.src_ip6 = i_cfg.src_ip6;
    answer_in.dscp = i_cfg.dscp;
    answer_in.udp_src_port = i_cfg.udp_src_port;
    answer_in.own_port = i_cfg.own_port;
    answer_in.domain = i_cfg.domain;
    if (i_kind == TX_PDELAY_FUP) begin
      answer_in = answer_r;
    end
  end

  always_comb begin
    cfg_in.transport = answer_in.transport;
    cfg_in.vlan_en = answer_in.vlan_en;
    cfg_in.vlan_pcp = answer_in.vlan_pcp;
    cfg_in.vlan_vid = answer_in.vlan_vid;
    cfg_in.src_mac = answer_in.src_mac;
    cfg_in.src_ip4 = answer_in.src_ip4;
    cfg_in.src_ip6 = answer_in.src_ip6;
    cfg_in.dscp = answer_in.dscp;
    cfg_in.udp_src_port = answer_in.udp_src_port;
    cfg_in.own_port = answer_in.own_port;
    cfg_in.domain = answer_in.domain;
    cfg_in.dst_mac = i_cfg.dst_mac;
    cfg_in.dst_ip4 = i_cfg.dst_ip4;
    cfg_in.dst_ip6 = i_cfg.dst_ip6;
    cfg_in.hop_limit = i_cfg.hop_limit;
    if (peer_in) begin
      case (answer_in.transport)
        TSTX_IPV4: cfg_in.dst_mac = PDELAY_MAC_IPV4;
        TSTX_IPV6: cfg_in.dst_mac = PDELAY_MAC_IPV6;
        default:   cfg_in.dst_mac = PDELAY_MAC_L2;
      endcase
      cfg_in.dst_ip4   = PDELAY_IPV4;
      cfg_in.dst_ip6   = PDELAY_IPV6;
      cfg_in.hop_limit = PDELAY_HOP_LIMIT;
    end
  end

  // Message fields and their checksum pairs, loaded with the copy. The pairs of each source are added before
  // the choice of kind, so the adders do not wait for the request order.
  function automatic logic [FIELD_WORDS-1:0][15:0] words_of(
      input logic [47:0] sec, input logic [31:0] ns, input ival_t correction,
      input logic [PORT_ID_W-1:0] req_port, input logic [15:0] control_log,
      input logic [15:0] fixed);
    logic [FIELD_WORDS-1:0][15:0] words;
    words[0] = sec[47:32];
    words[1] = sec[31:16];
    words[2] = sec[15:0];
    words[3] = ns[31:16];
    words[4] = ns[15:0];
    for (int word = 0; word < 4; word++) begin
      words[5+word] = correction[(3-word)*16+:16];
    end
    for (int word = 0; word < PORT_ID_W / 16; word++) begin
      words[9+word] = req_port[(PORT_ID_W/16-1-word)*16+:16];
    end
    words[14] = control_log;
    words[15] = fixed;
    return words;
  endfunction

  function automatic logic [PAIR_TERMS-1:0][PAIR_W-1:0] pairs_of(
      input logic [FIELD_WORDS-1:0][15:0] words);
    logic [PAIR_TERMS-1:0][PAIR_W-1:0] pairs;
    for (int pair = 0; pair < PAIR_TERMS; pair++) begin
      pairs[pair] = PAIR_W'(words[2*pair]) + PAIR_W'(words[2*pair+1]);
    end
    return pairs;
  endfunction

  always_comb begin
    dreq_pairs =
        pairs_of(words_of(i_own_sec, i_own_ns, '0, '0, {DREQ_CONTROL, NO_INTERVAL}, DREQ_FIXED));
    preq_pairs = pairs_of(
        words_of(i_own_sec, i_own_ns, '0, '0, {PDELAY_CONTROL, i_log_interval}, PREQ_FIXED));
    resp_pairs = pairs_of(
      words_of(
        i_resp.body_sec,
        i_resp.body_ns,
        i_resp.correction,
        i_resp.req_port,
        {
          PDELAY_CONTROL, NO_INTERVAL
        },
        RESP_FIXED)
    );
    fup_pairs = pairs_of(
      words_of(
        i_fup.body_sec,
        i_fup.body_ns,
        i_fup.correction,
        i_fup.req_port,
        {
          PDELAY_CONTROL, NO_INTERVAL
        },
        FUP_FIXED)
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      cfg_r  <= cfg_in;
      kind_r <= i_kind;
      case (i_kind)
        TX_PDELAY_FUP: begin
          body_sec_r <= i_fup.body_sec;
          body_ns_r <= i_fup.body_ns;
          correction_r <= i_fup.correction;
          req_port_r <= i_fup.req_port;
          log_r <= NO_INTERVAL;
          pair_r <= fup_pairs;
        end
        TX_PDELAY_RESP: begin
          body_sec_r <= i_resp.body_sec;
          body_ns_r <= i_resp.body_ns;
          correction_r <= i_resp.correction;
          req_port_r <= i_resp.req_port;
          log_r <= NO_INTERVAL;
          pair_r <= resp_pairs;
        end
        TX_PDELAY_REQ: begin
          body_sec_r <= i_own_sec;
          body_ns_r <= i_own_ns;
          correction_r <= '0;
          req_port_r <= '0;
          log_r <= i_log_interval;
          pair_r <= preq_pairs;
        end
        default: begin
          body_sec_r <= i_own_sec;
          body_ns_r <= i_own_ns;
          correction_r <= '0;
          req_port_r <= '0;
          log_r <= NO_INTERVAL;
          pair_r <= dreq_pairs;
        end
      endcase
    end
    if (i_load && i_kind == TX_PDELAY_RESP) begin
      answer_r <= answer_in;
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

  // Header values of the kind
  assign peer = kind_r != TX_DELAY_REQ;
  assign ptp_length = peer ? 16'(PDELAY_BYTES) : 16'(DREQ_BYTES);
  assign flags = (kind_r == TX_PDELAY_RESP) ? TWO_STEP_FLAG : 16'h0000;
  assign control = peer ? PDELAY_CONTROL : DREQ_CONTROL;
  assign log_interval = log_r;
  assign udp_dst_port = (kind_r == TX_PDELAY_FUP) ? PTP_GENERAL_PORT : PTP_EVENT_PORT;
  assign udp_length = peer ? PDELAY_UDP_LENGTH : DREQ_UDP_LENGTH;
  assign ip4_length = peer ? PDELAY_IP4_LENGTH : DREQ_IP4_LENGTH;

  always_comb begin
    case (kind_r)
      TX_DELAY_REQ:   type_byte = {4'h0, PTP_DELAY_REQ};
      TX_PDELAY_REQ:  type_byte = {4'h0, PTP_PDELAY_REQ};
      TX_PDELAY_RESP: type_byte = {4'h0, PTP_PDELAY_RESP};
      default:        type_byte = {4'h0, PTP_PDELAY_RESP_FU};
    endcase
  end

  // IPv4 header checksum
  assign ip4_words[0] = {4'h4, 4'h5, cfg_r.dscp, 2'b00};
  assign ip4_words[1] = ip4_length + IP4_DONT_FRAGMENT;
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

  // IPv6 UDP checksum: addresses, port identity, domain, UDP source port, sequenceId and the message pairs
  always_comb begin
    for (int word = 0; word < 8; word++) begin
      udp_words[word]   = PAIR_W'(cfg_r.src_ip6[word*16+:16]);
      udp_words[8+word] = PAIR_W'(cfg_r.dst_ip6[word*16+:16]);
    end
    for (int word = 0; word < PORT_ID_W / 16; word++) begin
      udp_words[16+word] = PAIR_W'(cfg_r.own_port[word*16+:16]);
    end
    udp_words[21] = PAIR_W'({cfg_r.domain, 8'h00});
    udp_words[22] = PAIR_W'(cfg_r.udp_src_port);
    udp_words[23] = PAIR_W'(i_seq);
    for (int pair = 0; pair < PAIR_TERMS; pair++) begin
      udp_words[COPY_TERMS+1+pair] = pair_r[pair];
    end
  end

  lh_ts_tx_csum #(
      .N_TERMS(UDP_TERMS),
      .TERM_W (PAIR_W)
  ) u_udp_sum (
      .i_clk  (i_clk),
      .i_words(udp_words),
      .o_sum  (udp_sum)
  );

  // A computed UDP checksum of zero goes out as all ones, because zero means no checksum
  assign ip4_csum = ~ip4_sum;
  assign udp_csum = (udp_sum == 16'hFFFF) ? 16'hFFFF : ~udp_sum;

  // Frame fields. The requestingPortIdentity of own requests is zero, which is Pdelay_Req's reserved tail and
  // the padding of an untagged L2 Delay_Req.
  assign vlan_tci = {cfg_r.vlan_pcp, 1'b0, cfg_r.vlan_vid};
  assign is_ip4 = cfg_r.transport == TSTX_IPV4;
  assign is_ip6 = cfg_r.transport == TSTX_IPV6;

  assign ptp_msg = {
    type_byte,
    PTP_VERSION_BYTE,
    ptp_length,
    cfg_r.domain,
    8'h00,
    flags,
    correction_r,
    32'h0,
    cfg_r.own_port,
    i_seq,
    control,
    log_interval,
    body_sec_r,
    body_ns_r,
    req_port_r
  };

  assign ip4_hdr = {
    4'h4,
    4'h5,
    cfg_r.dscp,
    2'b00,
    ip4_length,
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
    udp_length,
    IP_UDP,
    cfg_r.hop_limit,
    cfg_r.src_ip6,
    cfg_r.dst_ip6
  };

  assign udp4_hdr = {cfg_r.udp_src_port, udp_dst_port, udp_length, 16'h0000};
  assign udp6_hdr = {cfg_r.udp_src_port, udp_dst_port, udp_length, udp_csum};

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

  // Length and last beat. The frame length is at most 120, so seven bits hold it.
  localparam int LENGTH_W = 7;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam logic [LENGTH_W-1:0] L2_HEAD_BYTES = LENGTH_W'(MAC_BYTES + 2);
  localparam logic [LENGTH_W-1:0] IP4_HEAD_BYTES = LENGTH_W'(MAC_BYTES + 2 + IP4_BYTES + UDP_BYTES);
  localparam logic [LENGTH_W-1:0] IP6_HEAD_BYTES = LENGTH_W'(MAC_BYTES + 2 + IP6_BYTES + UDP_BYTES);

  logic [LENGTH_W-1:0] head_bytes;
  logic [LENGTH_W-1:0] frame_bytes;
  logic [LENGTH_W-1:0] sent_bytes;
  logic [LENGTH_W-1:0] last_index;

  always_comb begin
    if (is_ip6) begin
      head_bytes = IP6_HEAD_BYTES;
    end else if (is_ip4) begin
      head_bytes = IP4_HEAD_BYTES;
    end else begin
      head_bytes = L2_HEAD_BYTES;
    end
  end

  assign frame_bytes = head_bytes + (peer ? LENGTH_W'(PDELAY_BYTES) : LENGTH_W'(DREQ_BYTES)) +
      (cfg_r.vlan_en ? LENGTH_W'(TAG_BYTES) : '0);
  assign sent_bytes = (frame_bytes < LENGTH_W'(MIN_FRAME_BYTES)) ? LENGTH_W'(MIN_FRAME_BYTES) : frame_bytes;
  assign last_index = sent_bytes - 1'b1;
  assign o_beats = 4'(last_index >> BEAT_SHIFT) + 4'd1;
  assign o_last_keep = {KEEP_W{1'b1}} >> (BEAT_BYTES - 1 - int'(last_index[BEAT_SHIFT-1:0]));

`ifndef SYNTHESIS
  // Checksums recomputed from the image
  localparam int IP_OFFSET = MAC_BYTES + 2;

  logic [31:0] check_total;
  logic [15:0] ip4_check;
  logic [15:0] udp6_check;
  int          ip_start;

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
    ip_start = IP_OFFSET + (cfg_r.vlan_en ? TAG_BYTES : 0);
    ip4_check = fold(image_words(o_image, ip_start, IP4_BYTES));
    check_total = image_words(o_image, ip_start + 8, 32) + image_words(
        o_image, ip_start + IP6_BYTES, int'(udp_length)) + 32'(udp_length) + 32'(IP_UDP);
    udp6_check = fold(check_total);
  end

  // The checksum pairs are loaded with the copy, so before the first request after a reset they need not
  // match it
  logic loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= 1'b0;
    end else if (i_load) begin
      loaded_r <= 1'b1;
    end
  end

  // A ready image holds checksums that verify
  a_ip4_checksum :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_ready && loaded_r && is_ip4 |-> ip4_check == 16'hFFFF);
  a_udp6_checksum :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_ready && loaded_r && is_ip6 |-> udp6_check == 16'hFFFF);

  // The image is ready a fixed time after the request
  a_ready_after_start :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && i_start |-> (!o_ready) [* (SUM_WAIT + 1)] ##1 o_ready);
`endif

endmodule
