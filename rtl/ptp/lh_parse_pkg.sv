// PTP parser configuration, status and internal types
package lh_parse_pkg;

  import lh_pkg::CNT_W;

  typedef struct packed {
    logic l2_en;
    logic ipv4_en;
    logic ipv6_en;
  } parse_cfg_t;

  typedef struct packed {
    logic [CNT_W-1:0] cnt_frames;
    logic [CNT_W-1:0] cnt_sync;
    logic [CNT_W-1:0] cnt_follow_up;
    logic [CNT_W-1:0] cnt_delay_resp;
    logic [CNT_W-1:0] cnt_mac_err;
    logic [CNT_W-1:0] cnt_truncated;
    logic [CNT_W-1:0] cnt_version;
    logic [CNT_W-1:0] cnt_bad_ns;
    logic [CNT_W-1:0] cnt_fragment;
    logic [CNT_W-1:0] cnt_ipv6_ext;
    logic [CNT_W-1:0] cnt_non_ptp;
    logic [CNT_W-1:0] cnt_announce;
    logic [CNT_W-1:0] cnt_signaling;
    logic [CNT_W-1:0] cnt_management;
    logic [CNT_W-1:0] cnt_pdelay;
    logic [CNT_W-1:0] cnt_other_type;
    logic             evt_drop;
  } parse_sts_t;

  // Byte offsets inside the first two beats of a frame
  localparam int BASE_W = 7;

  // Header walk result
  typedef enum logic [1:0] {
    HDR_NONE     = 2'd0,
    HDR_PTP      = 2'd1,
    HDR_FRAGMENT = 2'd2,
    HDR_IPV6_EXT = 2'd3
  } hdr_kind_e;

  typedef enum logic [1:0] {
    XPORT_L2   = 2'd0,
    XPORT_IPV4 = 2'd1,
    XPORT_IPV6 = 2'd2
  } xport_e;

  // base is the frame offset of the capture window, 8 bytes ahead of the PTP header. need is the
  // frame length below which the frame does not hold the headers that decided its kind.
  typedef struct packed {
    hdr_kind_e         kind;
    xport_e            xport;
    logic [BASE_W-1:0] base;
    logic [BASE_W-1:0] need;
  } hdr_t;

  // Frame outcomes, one counter each
  typedef enum logic [3:0] {
    OUT_SYNC       = 4'd0,
    OUT_FOLLOW_UP  = 4'd1,
    OUT_DELAY_RESP = 4'd2,
    OUT_MAC_ERR    = 4'd3,
    OUT_TRUNCATED  = 4'd4,
    OUT_VERSION    = 4'd5,
    OUT_BAD_NS     = 4'd6,
    OUT_FRAGMENT   = 4'd7,
    OUT_IPV6_EXT   = 4'd8,
    OUT_NON_PTP    = 4'd9,
    OUT_ANNOUNCE   = 4'd10,
    OUT_SIGNALING  = 4'd11,
    OUT_MANAGEMENT = 4'd12,
    OUT_PDELAY     = 4'd13,
    OUT_OTHER_TYPE = 4'd14
  } outcome_e;

  // Only the parser reads this, the register group does not
  /* verilator lint_off UNUSEDPARAM */
  localparam int N_OUTCOMES = 15;
  /* verilator lint_on UNUSEDPARAM */

endpackage
