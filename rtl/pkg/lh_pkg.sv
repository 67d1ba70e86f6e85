// Loggerhead-TSU shared types, sizes and register map
package lh_pkg;

  // Build sizes
  localparam int N_FEED_PORTS = 4;
  localparam int N_PORTS = 5;
  localparam int TIMING_PORT = 4;
  localparam int N_FEEDS = 2;
  localparam int N_REC_SRC = 4;
  localparam int WINDOW = 4096;
  localparam int WINDOW_W = 12;
  localparam int SEQ_W = 32;
  localparam int TAG_W = 16;
  localparam int SOF_DEPTH = 64;
  localparam int SOF_IDX_W = 6;
  localparam int SOF_TAG_HI_W = TAG_W - SOF_IDX_W;
  localparam int OFFSET_W = 14;
  localparam int LANE_W = 4;
  localparam int LANE_FIFO_DEPTH = 16;
  localparam int MATCH_FIFO_DEPTH = 16;
  localparam int HIST_BINS = 64;
  localparam int HIST_BIN_W = 6;
  localparam int HIST_CNT_W = 40;
  localparam int STAMP_LATENCY = 4;

  // Stream and bus widths
  localparam int STREAM_W = 128;
  localparam int KEEP_W = STREAM_W / 8;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_ID_W = 4;
  localparam int CSR_DATA_W = 32;
  localparam int CSR_ADDR_W = 16;
  localparam int REC_W = 256;
  localparam int REC_BYTES = REC_W / 8;
  localparam int CNT_W = 32;

  // Time constants
  localparam logic [31:0] NS_PER_SEC = 32'd1_000_000_000;
  localparam int SUBNS_W = 16;
  // one second in interval units (2^-16 ns)
  localparam logic [63:0] IVAL_PER_SEC = 64'd1_000_000_000 << SUBNS_W;
  localparam int TS_ADD_LAT = 2;
  localparam int TS_SUB_LAT = 2;
  localparam logic [39:0] ADDEND_NOMINAL = {8'd3, 32'd0};
  // 0.32 ns in units of 2^-24 ns
  localparam logic [31:0] BYTE_TIME_DEFAULT = 32'd5_368_709;

  // Timestamp: seconds, ns below 10^9, subns in 2^-16 ns
  typedef struct packed {
    logic [47:0] sec;
    logic [31:0] ns;
    logic [15:0] subns;
  } ts_t;

  // Signed interval in 2^-16 ns
  typedef logic signed [63:0] ival_t;

  // Record interval in 2^-8 ns, saturating
  typedef logic signed [31:0] rival_t;
  typedef logic [31:0] rlat_t;

  // Published time bus
  typedef struct packed {
    ts_t        now;
    logic [3:0] epoch;
    logic       sec_edge;
    logic       stepped;
  } tod_bus_t;

  // Step-free elapsed time for the matchers' age-out: ns since reset, advanced by the addend alone, and
  // its value in the first cycle that the bus showed the last step or set
  localparam int ELAPSED_W = 64;

  typedef struct packed {
    logic [ELAPSED_W-1:0] count;
    logic                 mark_valid;
    logic [ELAPSED_W-1:0] mark;
  } elapsed_t;

  // Decode event from the feed handler
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [OFFSET_W-1:0] end_off;
    logic                feed;
    logic [SEQ_W-1:0]    seq;
    logic                winner;
  } evt_t;

  typedef struct packed {
    logic epoch_cross;
    logic stale;
    logic sof_bad;
  } stamp_flags_t;

  // Stamp returned to the feed handler
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SEQ_W-1:0] seq;
    ts_t              stamp;
    logic [3:0]       epoch;
    stamp_flags_t     flags;
  } stamp_t;

  // SOF table entry
  typedef struct packed {
    ts_t                     sof;
    logic [3:0]              epoch;
    logic [SOF_TAG_HI_W-1:0] tag_hi;
    logic                    ok;
  } sof_entry_t;

  // Frame start report of a receive port
  typedef struct packed {
    ts_t              sof;
    logic [3:0]       epoch;
    logic             ok;
    logic [TAG_W-1:0] tag;
  } sof_info_t;

  typedef enum logic {
    LINE_A = 1'b0,
    LINE_B = 1'b1
  } line_e;

  // Stamped message in a lane FIFO
  typedef struct packed {
    logic             feed;
    line_e            line;
    logic [SEQ_W-1:0] seq;
    ts_t              stamp;
    logic [3:0]       epoch;
    rlat_t            latency;
    logic             lat_valid;
    logic             winner;
    stamp_flags_t     flags;
  } smsg_t;

  // Histogram sample offered by a matcher
  typedef struct packed {
    logic   lat_valid;
    rlat_t  latency;
    logic   skew_valid;
    rival_t skew;
  } hist_smp_t;

  // PTP message types
  localparam logic [3:0] PTP_SYNC = 4'h0;
  localparam logic [3:0] PTP_DELAY_REQ = 4'h1;
  localparam logic [3:0] PTP_PDELAY_REQ = 4'h2;
  localparam logic [3:0] PTP_PDELAY_RESP = 4'h3;
  localparam logic [3:0] PTP_FOLLOW_UP = 4'h8;
  localparam logic [3:0] PTP_DELAY_RESP = 4'h9;
  localparam logic [3:0] PTP_PDELAY_RESP_FU = 4'hA;
  localparam logic [3:0] PTP_ANNOUNCE = 4'hB;
  localparam logic [3:0] PTP_SIGNALING = 4'hC;
  localparam logic [3:0] PTP_MANAGEMENT = 4'hD;

  // Port identity: clockIdentity in bits 79:16, portNumber in 15:0
  localparam int PORT_ID_W = 80;
  localparam int PTP_SEQ_W = 16;

  // Parsed PTP message, parser to engine, one per accepted frame after its last beat
  typedef struct packed {
    logic [3:0]           msg_type;
    logic [3:0]           version;
    logic [15:0]          msg_len;
    logic [7:0]           domain;
    logic [15:0]          flags;
    ival_t                correction;
    logic [PORT_ID_W-1:0] src_port;
    logic [PTP_SEQ_W-1:0] seq_id;
    logic signed [7:0]    log_interval;
    logic [47:0]          body_sec;
    logic [31:0]          body_ns;
    logic [PORT_ID_W-1:0] req_port;
    ts_t                  sof;
    logic [3:0]           sof_epoch;
    logic                 sof_ok;
  } ptp_msg_t;

  // Outcome of one Delay_Req, transmitter to engine. ok is 0 when the request was abandoned.
  typedef struct packed {
    logic [PTP_SEQ_W-1:0] seq_id;
    ts_t                  t3;
    logic [3:0]           epoch;
    logic                 ok;
  } dreq_done_t;

  // Frame kinds of the timing transmitter
  typedef enum logic [1:0] {
    TX_DELAY_REQ   = 2'd0,
    TX_PDELAY_REQ  = 2'd1,
    TX_PDELAY_RESP = 2'd2,
    TX_PDELAY_FUP  = 2'd3
  } tx_kind_e;

  // Fields of an answer frame, responder to transmitter. body is t2 for a Pdelay_Resp and t3 for a
  // Pdelay_Resp_Follow_Up, seconds and ns only.
  typedef struct packed {
    logic [PTP_SEQ_W-1:0] seq_id;
    logic [PORT_ID_W-1:0] req_port;
    logic [47:0]          body_sec;
    logic [31:0]          body_ns;
    ival_t                correction;
  } tx_answer_t;

  // Outcome of one peer delay frame, transmitter to engine. ok is 0 when the frame was abandoned.
  typedef struct packed {
    tx_kind_e             kind;
    logic [PTP_SEQ_W-1:0] seq_id;
    ts_t                  egress;
    logic [3:0]           epoch;
    logic                 ok;
  } tx_done_t;

  // Link delay sample, engine to servo
  typedef struct packed {
    ival_t                delay;
    logic [PTP_SEQ_W-1:0] seq_id;
  } link_sample_t;

  // Measurement, engine to servo. A coarse measurement carries t2 - t1 as a normalized
  // (seconds, ns, subns) amount and nothing else.
  typedef struct packed {
    logic                 coarse;
    ival_t                ms;
    ival_t                sm;
    logic                 sm_fresh;
    logic [PTP_SEQ_W-1:0] seq_id;
    logic [PTP_SEQ_W-1:0] sm_seq_id;
    logic signed [7:0]    log_interval;
    logic [3:0]           epoch;
    logic signed [47:0]   coarse_sec;
    logic [31:0]          coarse_ns;
    logic [15:0]          coarse_subns;
  } ptp_meas_t;

  // Servo commands to the counter
  typedef struct packed {
    logic               own;
    logic               addend_wr;
    logic [39:0]        addend;
    logic               step_wr;
    logic signed [47:0] step_sec;
    logic [31:0]        step_ns;
    logic [15:0]        step_subns;
  } servo_cmd_t;

  // Records
  typedef enum logic [3:0] {
    REC_NONE      = 4'd0,
    REC_PAIR      = 4'd1,
    REC_SOLO      = 4'd2,
    REC_LOSS      = 4'd3,
    REC_HIST_HDR  = 4'd4,
    REC_HIST_BINS = 4'd5
  } rec_type_e;

  typedef enum logic [3:0] {
    REASON_NONE      = 4'd0,
    REASON_LATE      = 4'd1,
    REASON_DUPLICATE = 4'd2,
    REASON_AGED_SEQ  = 4'd3,
    REASON_AGED      = 4'd4
  } solo_reason_e;

  // Record sources, also the record writer input index
  localparam logic [3:0] SRC_MATCH0 = 4'd0;
  localparam logic [3:0] SRC_MATCH1 = 4'd1;
  localparam logic [3:0] SRC_HIST0 = 4'd2;
  localparam logic [3:0] SRC_HIST1 = 4'd3;

  // Record flag bits
  localparam int RF_STAMP_VALID = 0;
  localparam int RF_SKEW_VALID = 1;
  localparam int RF_LAT_A_VALID = 2;
  localparam int RF_LAT_B_VALID = 3;
  localparam int RF_WIN_A = 4;
  localparam int RF_WIN_B = 5;
  localparam int RF_LINE_B = 6;
  localparam int RF_FLAGS_A = 7;
  localparam int RF_FLAGS_B = 10;
  localparam int RF_LAT_SAT = 0;
  localparam int RF_SKEW_SAT = 1;

  // Word 0 of every record except bin records
  typedef struct packed {
    logic [15:0] flags;
    logic [3:0]  reason;
    logic [3:0]  epoch;
    logic [3:0]  source;
    rec_type_e   rtype;
  } rec_hdr_t;

  // Timestamp as three little-endian words: ns, sec[31:0], {sec[47:32], subns}
  typedef struct packed {
    logic [15:0] sec_hi;
    logic [15:0] subns;
    logic [31:0] sec_lo;
    logic [31:0] ns;
  } rec_ts_t;

  typedef struct packed {
    rlat_t            lat_b;
    rlat_t            lat_a;
    rival_t           skew;
    rec_ts_t          stamp_a;
    logic [SEQ_W-1:0] seq;
    rec_hdr_t         hdr;
  } rec_pair_t;

  typedef struct packed {
    logic [31:0]      reserved_w7;
    rlat_t            latency;
    logic [31:0]      reserved_w5;
    rec_ts_t          stamp;
    logic [SEQ_W-1:0] seq;
    rec_hdr_t         hdr;
  } rec_solo_t;

  typedef struct packed {
    rec_ts_t     last_drop;
    rec_ts_t     first_drop;
    logic [31:0] count;
    rec_hdr_t    hdr;
  } rec_loss_t;

  typedef struct packed {
    logic [15:0] merged;
    logic [15:0] snap_index;
    logic [7:0]  skew_total_hi;
    logic [7:0]  lat_total_hi;
    logic [15:0] reserved_w6;
    logic [31:0] skew_total_lo;
    logic [31:0] lat_total_lo;
    rec_ts_t     snap_time;
    rec_hdr_t    hdr;
  } rec_hist_hdr_t;

  localparam int HIST_BINS_PER_REC = 6;
  localparam int HIST_RECS_PER_HIST = (HIST_BINS + HIST_BINS_PER_REC - 1) / HIST_BINS_PER_REC;

  typedef struct packed {
    logic [HIST_BINS_PER_REC-1:0][HIST_CNT_W-1:0] counts;
    logic [HIST_BIN_W-1:0]                        first_bin;
    logic                                         reserved;
    logic                                         skew_hist;
    logic [3:0]                                   source;
    rec_type_e                                    rtype;
  } rec_hist_bins_t;

  typedef logic [REC_W-1:0] rec_t;

  // Descriptor as software posts it, and the status written back over it
  typedef struct packed {
    logic [31:0] reserved_w7;
    logic [31:0] reserved_w6;
    logic [31:0] status;
    logic [31:0] byte_count;
    logic [31:0] control;
    logic [31:0] length;
    logic [63:0] addr;
  } desc_t;

  localparam int DESC_CTRL_IRQ = 0;
  localparam int DESC_ST_DONE = 0;
  localparam int DESC_ST_ERROR = 1;
  localparam int DESC_ST_LOSS = 2;
  localparam int DESC_ST_BAD = 3;
  localparam int DESC_ST_TIMEOUT = 4;
  localparam int DESC_ST_RESET = 5;
  localparam int DESC_BYTES = 32;
  localparam int BUF_ALIGN = 256;
  localparam int BUF_MIN_BYTES = 4096;
  localparam int MAX_DATA_BURSTS = 32;
  localparam int MAX_WB_BURSTS = 4;
  localparam int BURST_BEATS = 8;
  localparam int DESC_CACHE_DEPTH = 8;

  // Interrupt sources
  localparam int IRQ_DMA_DONE = 0;
  localparam int IRQ_DMA_ERR = 1;
  localparam int IRQ_DMA_DROP = 2;
  localparam int IRQ_HIST_DONE = 3;
  localparam int IRQ_TOD_REFUSED = 4;
  localparam int IRQ_SOF_ERR = 5;
  localparam int IRQ_STAMP_FLAG = 6;
  localparam int IRQ_TOD_SNAP = 7;
  localparam int IRQ_PARSE_DROP = 8;
  localparam int IRQ_PTP_DISCARD = 9;
  localparam int IRQ_DREQ_LOST = 10;
  localparam int IRQ_SERVO_HOLDOVER = 11;
  localparam int IRQ_SERVO_STEP = 12;
  localparam int IRQ_SERVO_LOCK = 13;
  localparam int IRQ_PPS_EVENT = 14;
  localparam int IRQ_PPS_OVERFLOW = 15;
  localparam int IRQ_PDELAY_DISCARD = 16;
  localparam int IRQ_PDELAY_SAMPLE = 17;
  localparam int N_IRQ = 18;

  // Unit configuration and status

  typedef struct packed {
    logic [39:0]        addend;
    logic               addend_wr;
    logic [39:0]        addend_min;
    logic [39:0]        addend_max;
    logic               clamp_wr;
    logic signed [47:0] step_sec;
    logic [31:0]        step_ns;
    logic [15:0]        step_subns;
    logic               step_wr;
    ts_t                set_time;
    logic               set_wr;
    ival_t              slew_amt;
    logic               slew_wr;
    logic [31:0]        slew_rate;
    logic signed [15:0] utc_pending;
    logic [47:0]        utc_apply_sec;
    logic               utc_wr;
    logic               snap_req;
  } tod_cfg_t;

  typedef struct packed {
    logic [39:0]        addend;
    logic signed [15:0] utc_offset;
    logic [47:0]        utc_sec;
    logic               utc_pending;
    logic               slew_active;
    ival_t              slew_remain;
    ts_t                snap_time;
    logic [3:0]         snap_epoch;
    logic [47:0]        snap_utc_sec;
    logic               snap_valid;
    logic [CNT_W-1:0]   cnt_step;
    logic [CNT_W-1:0]   cnt_set;
    logic [CNT_W-1:0]   cnt_refused;
    logic [CNT_W-1:0]   cnt_clamp;
    logic               evt_refused;
    logic               evt_snap;
    logic [39:0]        addend_min;
    logic [39:0]        addend_max;
    logic               evt_servo_taken;
    logic               evt_servo_refused;
  } tod_sts_t;

  typedef struct packed {
    logic [31:0] rx_latency;
  } tsrx_cfg_t;

  typedef struct packed {
    logic [TAG_W-1:0] last_tag;
    logic [CNT_W-1:0] cnt_frames;
    logic [CNT_W-1:0] cnt_no_sideband;
    logic [CNT_W-1:0] cnt_stray_sideband;
    logic [CNT_W-1:0] cnt_mac_err;
    logic             evt_err;
  } tsrx_sts_t;

  typedef struct packed {
    line_e line;
  } stamp_cfg_t;

  typedef struct packed {
    logic [4:0]       fifo_level;
    logic [CNT_W-1:0] cnt_events;
    logic [CNT_W-1:0] cnt_stale;
    logic [CNT_W-1:0] cnt_sof_bad;
    logic [CNT_W-1:0] cnt_epoch;
    logic             evt_flag;
  } stamp_sts_t;

  typedef struct packed {
    logic        flush;
    logic        resync;
    logic        scrub_en;
    logic [31:0] age_out_ns;
  } match_cfg_t;

  typedef struct packed {
    logic             high_valid;
    logic [SEQ_W-1:0] high_seq;
    logic [12:0]      pending;
    logic [CNT_W-1:0] cnt_lookups;
    logic [CNT_W-1:0] cnt_installs;
    logic [CNT_W-1:0] cnt_pairs;
    logic [CNT_W-1:0] cnt_late;
    logic [CNT_W-1:0] cnt_dup;
    logic [CNT_W-1:0] cnt_aged_seq;
    logic [CNT_W-1:0] cnt_aged;
    logic [CNT_W-1:0] cnt_flushed;
    logic [CNT_W-1:0] cnt_stamp_invalid;
    logic [CNT_W-1:0] cnt_scrub_pause;
  } match_sts_t;

  typedef struct packed {
    logic        enable;
    logic        snap_req;
    logic [7:0]  snap_period;
    rlat_t       lat_base;
    logic [4:0]  lat_shift;
    rival_t      skew_base;
    logic [4:0]  skew_shift;
  } hist_cfg_t;

  typedef struct packed {
    logic             dump_busy;
    logic             snap_pending;
    logic             active_bank;
    logic             lat_sat;
    logic             skew_sat;
    logic [CNT_W-1:0] cnt_snapshots;
    logic [CNT_W-1:0] cnt_merged;
    logic [CNT_W-1:0] cnt_lat_samples;
    logic [CNT_W-1:0] cnt_skew_samples;
    logic             evt_done;
  } hist_sts_t;

  typedef struct packed {
    logic        enable;
    logic        ring_reset;
    logic [63:0] ring_base;
    logic [4:0]  ring_log2;
    logic [15:0] tail;
    logic        tail_wr;
    logic [15:0] flush_time;
    logic [31:0] buf_timeout;
    logic [7:0]  irq_count;
    logic [31:0] irq_time;
  } dma_cfg_t;

  typedef enum logic [1:0] {
    DMA_STOPPED   = 2'd0,
    DMA_RUNNING   = 2'd1,
    DMA_RESETTING = 2'd2,
    DMA_ERROR     = 2'd3
  } dma_state_e;

  typedef struct packed {
    dma_state_e                      state;
    logic [7:0]                      err_code;
    logic [63:0]                     err_addr;
    logic [15:0]                     head;
    logic [CNT_W-1:0]                cnt_records;
    logic [CNT_W-1:0]                cnt_loss_records;
    logic [N_FEEDS-1:0][CNT_W-1:0]   cnt_drop;
    logic [N_REC_SRC-1:0][CNT_W-1:0] cnt_lost;
    logic [CNT_W-1:0]                cnt_bursts;
    logic [CNT_W-1:0]                cnt_bad_desc;
    logic [CNT_W-1:0]                cnt_completions;
    logic [CNT_W-1:0]                cnt_bresp_err;
    logic [CNT_W-1:0]                cnt_rresp_err;
    logic                            evt_done;
    logic                            evt_err;
    logic                            evt_drop;
  } dma_sts_t;

  // Register map, byte addresses on the AXI4-Lite port
  localparam logic [15:0] CSR_ID = 16'h0000;
  localparam logic [15:0] CSR_VERSION = 16'h0004;
  localparam logic [15:0] CSR_SCRATCH = 16'h0008;
  localparam logic [15:0] CSR_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] CSR_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] CSR_BYTE_TIME = 16'h0020;
  localparam logic [15:0] CSR_LINE_SEL = 16'h0024;

  localparam logic [15:0] CSR_TOD_BASE = 16'h0100;
  localparam logic [15:0] CSR_TSRX_BASE = 16'h0200;
  localparam logic [15:0] CSR_TSRX_STRIDE = 16'h0020;
  localparam logic [15:0] CSR_STAMP_BASE = 16'h0300;
  localparam logic [15:0] CSR_STAMP_STRIDE = 16'h0020;
  localparam logic [15:0] CSR_MATCH_BASE = 16'h0400;
  localparam logic [15:0] CSR_MATCH_STRIDE = 16'h0080;
  localparam logic [15:0] CSR_HIST_BASE = 16'h0500;
  localparam logic [15:0] CSR_HIST_STRIDE = 16'h0080;
  localparam logic [15:0] CSR_DMA_BASE = 16'h0600;
  localparam logic [15:0] CSR_PARSE_BASE = 16'h0700;
  localparam logic [15:0] CSR_TSTX_BASE = 16'h0780;
  localparam logic [15:0] CSR_ENGINE_BASE = 16'h0800;
  localparam logic [15:0] CSR_SERVO_BASE = 16'h0A00;
  localparam logic [15:0] CSR_PPS_BASE = 16'h0B00;
  localparam logic [15:0] CSR_PDELAY_BASE = 16'h0C00;

  localparam logic [31:0] LH_ID_VALUE = 32'h4C48_5453;
  localparam logic [31:0] LH_VERSION_VALUE = 32'h0001_0100;
  localparam logic [N_FEED_PORTS-1:0] LINE_SEL_DEFAULT = 4'b1010;

  // Seconds helpers

  // x - y == 1 modulo 2^48 exactly when x ^ ~y equals (x | ~y) << 1, with no carry chain. The one wrapped case,
  // x = 0 with y all ones, is the case where x | ~y is zero, and is left out so that seconds never wrap.
  function automatic logic sec_one_ahead(input logic [47:0] x, input logic [47:0] y);
    logic [47:0] either;
    either = x | ~y;
    return ((x ^ ~y) == (either << 1)) && (either != '0);
  endfunction

  // Interval helpers

  // Interval to record interval, signed, saturating
  function automatic rival_t ival_to_rival(input ival_t value);
    ival_t shifted;
    shifted = value >>> 8;
    if (shifted > 64'sd2147483647) begin
      return 32'sh7fff_ffff;
    end
    if (shifted < -64'sd2147483648) begin
      return 32'sh8000_0000;
    end
    return shifted[31:0];
  endfunction

  // Interval to unsigned record latency, saturating, zero below zero
  function automatic rlat_t ival_to_rlat(input ival_t value);
    ival_t shifted;
    shifted = value >>> 8;
    if (shifted < 0) begin
      return '0;
    end
    if (shifted > 64'sd4294967295) begin
      return 32'hffff_ffff;
    end
    return shifted[31:0];
  endfunction

  function automatic rec_ts_t ts_to_rec(input ts_t value);
    rec_ts_t packed_ts;
    packed_ts.sec_hi = value.sec[47:32];
    packed_ts.subns = value.subns;
    packed_ts.sec_lo = value.sec[31:0];
    packed_ts.ns = value.ns;
    return packed_ts;
  endfunction

endpackage
