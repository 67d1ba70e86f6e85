// Delay_Req transmitter configuration and status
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

  // Frame image size, the longest frame (IPv6 with a tag, 110 bytes) rounded up to whole beats
  localparam int TSTX_FRAME_BYTES = 112;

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
  } tstx_sts_t;

endpackage
