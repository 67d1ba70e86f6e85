// Timing transmitter configuration and status
package lh_tstx_pkg;

  import lh_pkg::CNT_W;
  import lh_pkg::PORT_ID_W;
  import lh_pkg::PTP_SEQ_W;

  // The transmitter and its register group each read only some of these
  /* verilator lint_off UNUSEDPARAM */

  // Transport select. The reserved value 3 sends L2 frames.
  localparam logic [1:0] TSTX_L2 = 2'd0;
  localparam logic [1:0] TSTX_IPV4 = 2'd1;
  localparam logic [1:0] TSTX_IPV6 = 2'd2;

  localparam logic [15:0] PTP_EVENT_PORT = 16'd319;
  localparam logic [15:0] PTP_GENERAL_PORT = 16'd320;

  // Link-local peer delay destinations
  localparam logic [47:0] PDELAY_MAC_L2 = 48'h0180_C200_000E;
  localparam logic [47:0] PDELAY_MAC_IPV4 = 48'h0100_5E00_006B;
  localparam logic [47:0] PDELAY_MAC_IPV6 = 48'h3333_0000_006B;
  localparam logic [31:0] PDELAY_IPV4 = 32'hE000_006B;
  localparam logic [127:0] PDELAY_IPV6 = 128'hFF02_0000_0000_0000_0000_0000_0000_006B;
  localparam logic [7:0] PDELAY_HOP_LIMIT = 8'd1;

  // Frame image size, the longest frame (a tagged peer delay message over IPv6, 120 bytes) in whole beats
  localparam int TSTX_FRAME_BYTES = 128;

  /* verilator lint_on UNUSEDPARAM */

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
    logic [31:0]          tx_latency;
    logic [31:0]          timeout;
  } tstx_cfg_t;

  typedef struct packed {
    logic                 busy;
    logic [PTP_SEQ_W-1:0] next_seq;
    logic [CNT_W-1:0]     cnt_requests;
    logic [CNT_W-1:0]     cnt_refused;
    logic [CNT_W-1:0]     cnt_frames;
    logic [CNT_W-1:0]     cnt_sidebands;
    logic [CNT_W-1:0]     cnt_abandoned;
    logic [CNT_W-1:0]     cnt_stray;
    logic                 evt_abandon;
    logic [PTP_SEQ_W-1:0] next_pd_seq;
    logic [CNT_W-1:0]     cnt_pd_req_frames;
    logic [CNT_W-1:0]     cnt_pd_resp_frames;
    logic [CNT_W-1:0]     cnt_pd_fup_frames;
    logic [CNT_W-1:0]     cnt_pd_abandoned;
  } tstx_sts_t;

endpackage
