// Header walk of the PTP parser over the first two beats of a frame: tags, ethertype, IPv4 or IPv6 and
// where the UDP and PTP headers start. Purely combinational. Bytes that the frame does not have may hold
// anything, because every byte used here lies below the length the result asks for.
module lh_ptp_parse_hdr
  import lh_pkg::*;
  import lh_parse_pkg::*;
(
    input  logic [STREAM_W-1:0] i_beat0,
    // The walk never reaches past byte 31
    input  logic [STREAM_W-1:0] i_beat1,
    output hdr_t                o_hdr
);

  localparam int HEAD_BYTES = 2 * KEEP_W;

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] ETH_PTP = 16'h88F7;
  localparam logic [15:0] ETH_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_IPV6 = 16'h86DD;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [3:0] IPV4_MIN_IHL = 4'd5;

  localparam logic [BASE_W-1:0] MAC_HDR_BYTES = BASE_W'(14);
  localparam logic [BASE_W-1:0] UDP_HDR_BYTES = BASE_W'(8);
  localparam logic [BASE_W-1:0] IPV4_FIXED_BYTES = BASE_W'(20);
  localparam logic [BASE_W-1:0] IPV6_HDR_BYTES = BASE_W'(40);

  // Only the type fields and the IP header bytes are looked at
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HEAD_BYTES-1:0][7:0] head;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                       tag_outer;
  logic                       tag_inner;
  logic [          15:0]      ethertype;
  logic [    BASE_W-1:0]      l3_start;

  // Bytes 0, 6, 7 and 9 of the IP header
  logic [           7:0]      ip_first;
  logic [           7:0]      ip_byte6;
  logic [           7:0]      ip_byte7;
  logic [           7:0]      ip_byte9;

  logic                       ipv4;
  logic                       ipv6;
  logic                       fragment;
  logic [    BASE_W-1:0]      ipv4_udp;
  logic [    BASE_W-1:0]      ipv6_udp;

  function automatic logic is_tpid(input logic [15:0] value);
    return value == TPID_CTAG || value == TPID_STAG;
  endfunction

  function automatic logic is_ipv6_ext(input logic [7:0] next_header);
    case (next_header)
      8'd0, 8'd43, 8'd44, 8'd50, 8'd51, 8'd60, 8'd135, 8'd139, 8'd140, 8'd253, 8'd254: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  assign head = {i_beat1, i_beat0};

  // Tags
  assign tag_outer = is_tpid({head[12], head[13]});
  assign tag_inner = tag_outer && is_tpid({head[16], head[17]});

  always_comb begin
    if (tag_inner) begin
      ethertype = {head[20], head[21]};
      l3_start  = MAC_HDR_BYTES + BASE_W'(8);
      ip_first  = head[22];
      ip_byte6  = head[28];
      ip_byte7  = head[29];
      ip_byte9  = head[31];
    end else if (tag_outer) begin
      ethertype = {head[16], head[17]};
      l3_start  = MAC_HDR_BYTES + BASE_W'(4);
      ip_first  = head[18];
      ip_byte6  = head[24];
      ip_byte7  = head[25];
      ip_byte9  = head[27];
    end else begin
      ethertype = {head[12], head[13]};
      l3_start  = MAC_HDR_BYTES;
      ip_first  = head[14];
      ip_byte6  = head[20];
      ip_byte7  = head[21];
      ip_byte9  = head[23];
    end
  end

  // IP headers
  assign ipv4 = ethertype == ETH_IPV4 && ip_first[7:4] == 4'd4 && ip_first[3:0] >= IPV4_MIN_IHL;
  assign ipv6 = ethertype == ETH_IPV6 && ip_first[7:4] == 4'd6;
  assign fragment = ip_byte6[5] || ip_byte6[4:0] != '0 || ip_byte7 != '0;
  assign ipv4_udp = l3_start + BASE_W'({ip_first[3:0], 2'b00});
  assign ipv6_udp = l3_start + IPV6_HDR_BYTES;

  always_comb begin
    o_hdr.kind  = HDR_NONE;
    o_hdr.xport = XPORT_L2;
    o_hdr.base  = l3_start - UDP_HDR_BYTES;
    o_hdr.need  = l3_start;
    if (ethertype == ETH_PTP) begin
      o_hdr.kind = HDR_PTP;
    end else if (ipv4 && ip_byte9 == PROTO_UDP) begin
      o_hdr.xport = XPORT_IPV4;
      if (fragment) begin
        o_hdr.kind = HDR_FRAGMENT;
        o_hdr.need = l3_start + IPV4_FIXED_BYTES;
      end else begin
        o_hdr.kind = HDR_PTP;
        o_hdr.base = ipv4_udp;
        o_hdr.need = ipv4_udp + UDP_HDR_BYTES;
      end
    end else if (ipv6 && ip_byte6 == PROTO_UDP) begin
      o_hdr.kind  = HDR_PTP;
      o_hdr.xport = XPORT_IPV6;
      o_hdr.base  = ipv6_udp;
      o_hdr.need  = ipv6_udp + UDP_HDR_BYTES;
    end else if (ipv6 && is_ipv6_ext(ip_byte6)) begin
      o_hdr.kind  = HDR_IPV6_EXT;
      o_hdr.xport = XPORT_IPV6;
      o_hdr.need  = ipv6_udp;
    end
  end

endmodule
