// PTP engine configuration, status and internal types
package lh_engine_pkg;

  import lh_pkg::*;

  // Counters, in register order
  localparam int ECNT_SYNC = 0;
  localparam int ECNT_FOLLOW_UP = 1;
  localparam int ECNT_DELAY_RESP = 2;
  localparam int ECNT_MEAS = 3;
  localparam int ECNT_COARSE = 4;
  localparam int ECNT_DREQ = 5;
  localparam int ECNT_DREQ_LOST = 6;
  localparam int ECNT_DREQ_ABANDONED = 7;
  localparam int ECNT_DOMAIN = 8;
  localparam int ECNT_MASTER = 9;
  localparam int ECNT_DUPLICATE = 10;
  localparam int ECNT_STALE = 11;
  localparam int ECNT_SOF_BAD = 12;
  localparam int ECNT_FUP_NO_SYNC = 13;
  localparam int ECNT_SYNC_NO_FUP = 14;
  localparam int ECNT_RESP_PORT = 15;
  localparam int ECNT_RESP_UNKNOWN = 16;
  localparam int ECNT_EPOCH_SYNC = 17;
  localparam int ECNT_EPOCH_DELAY = 18;
  localparam int ECNT_RANGE = 19;
  localparam int N_ECNT = 20;

  // Counters whose increment is a discard, raising evt_discard
  localparam logic [N_ECNT-1:0] ECNT_DISCARDS = {
    1'b1,  // range
    1'b1,  // epoch delay
    1'b1,  // epoch sync
    1'b1,  // resp unknown
    1'b1,  // resp port
    1'b1,  // sync without follow_up
    1'b1,  // follow_up without sync
    1'b1,  // sof bad
    1'b1,  // stale
    1'b1,  // duplicate
    1'b1,  // master
    1'b1,  // domain
    8'b0
  };

  // Delay_Req exchange state
  typedef enum logic [1:0] {
    DREQ_IDLE  = 2'd0,
    DREQ_ASKED = 2'd1,
    DREQ_SENT  = 2'd2,
    DREQ_TIMED = 2'd3
  } dreq_state_e;

  localparam logic [31:0] LFSR_SEED_DEFAULT = 32'h1F2E_3D4C;

  // Queued message, the fields of ptp_msg_t that the engine uses
  typedef struct packed {
    logic [3:0]           msg_type;
    logic [7:0]           domain;
    logic                 two_step;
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
  } eng_msg_t;

  // Arithmetic operation: base + corr_a +/- corr_b, then the difference with ref_ts.
  // A measurement gives t1 and ms = t2 - t1, a delay exchange t4 and sm = t4 - t3.
  typedef struct packed {
    logic                 resp;
    ts_t                  base;
    ival_t                corr_a;
    ival_t                corr_b;
    ts_t                  ref_ts;
    logic [3:0]           ref_epoch;
    logic [PTP_SEQ_W-1:0] seq_id;
    logic signed [7:0]    log_interval;
  } eng_op_t;

  typedef struct packed {
    logic                 resp;
    logic                 range_err;
    logic                 coarse;
    ts_t                  base_sum;
    ts_t                  ref_ts;
    ival_t                diff;
    logic signed [47:0]   coarse_sec;
    logic [31:0]          coarse_ns;
    logic [15:0]          coarse_subns;
    logic [3:0]           ref_epoch;
    logic [PTP_SEQ_W-1:0] seq_id;
    logic signed [7:0]    log_interval;
  } eng_res_t;

  typedef struct packed {
    logic                 enable;
    logic                 restart;
    logic [7:0]           domain;
    logic                 learn;
    logic [PORT_ID_W-1:0] master_port;
    logic [7:0]           dreq_every;
    logic [31:0]          dreq_timeout;
    logic [31:0]          dreq_seed;
  } engine_cfg_t;

  // Last measurement, updated in one cycle
  typedef struct packed {
    ts_t                  t1;
    ts_t                  t2;
    ts_t                  t3;
    ts_t                  t4;
    ival_t                ms;
    ival_t                sm;
    logic [PTP_SEQ_W-1:0] seq_id;
    logic [PTP_SEQ_W-1:0] sm_seq_id;
    logic signed [7:0]    log_interval;
    logic [3:0]           epoch;
    logic                 coarse;
    logic                 sm_fresh;
  } engine_last_t;

  typedef struct packed {
    logic                         master_known;
    logic                         master_learned;
    logic [PORT_ID_W-1:0]         master_port;
    logic                         sync_pending;
    dreq_state_e                  dreq_state;
    logic                         dreq_due;
    logic                         dreq_armed;
    logic                         exchange_pending;
    logic [N_ECNT-1:0][CNT_W-1:0] cnt;
    engine_last_t                 last;
    logic                         evt_discard;
    logic                         evt_dreq_lost;
  } engine_sts_t;

  // The peer delay unit and its register group each read only some of these
  /* verilator lint_off UNUSEDPARAM */

  // Peer delay counters, in register order. Requester first, then responder, then the mode's discards.
  localparam int PCNT_REQ_SENT = 0;
  localparam int PCNT_REQ_ABANDONED = 1;
  localparam int PCNT_RESP = 2;
  localparam int PCNT_FUP = 3;
  localparam int PCNT_SAMPLE = 4;
  localparam int PCNT_LOST = 5;
  localparam int PCNT_STALE = 6;
  localparam int PCNT_DUPLICATE = 7;
  localparam int PCNT_MULTI = 8;
  localparam int PCNT_REQ_PORT = 9;
  localparam int PCNT_DOMAIN = 10;
  localparam int PCNT_FUP_NO_RESP = 11;
  localparam int PCNT_EPOCH = 12;
  localparam int PCNT_SOF_BAD = 13;
  localparam int PCNT_RQ_ANSWER = 14;
  localparam int PCNT_RQ_FULL = 15;
  localparam int PCNT_RQ_SOF_BAD = 16;
  localparam int PCNT_RQ_LOOP = 17;
  localparam int PCNT_RESP_SENT = 18;
  localparam int PCNT_FUP_SENT = 19;
  localparam int PCNT_NO_FUP = 20;
  localparam int PCNT_FUP_ABANDONED = 21;
  localparam int PCNT_E2E_IGNORED = 22;
  localparam int PCNT_P2P_DELAY_RESP = 23;
  localparam int N_PCNT = 24;

  // Delay mechanism
  localparam logic MECH_E2E = 1'b0;
  localparam logic MECH_P2P = 1'b1;

  /* verilator lint_on UNUSEDPARAM */

  // Peer delay counters whose increment is a discard, raising evt_discard
  localparam logic [N_PCNT-1:0] PCNT_DISCARDS = (N_PCNT'(1) << PCNT_REQ_ABANDONED) | (N_PCNT'(1) << PCNT_LOST)
      | (N_PCNT'(1) << PCNT_STALE) | (N_PCNT'(1) << PCNT_DUPLICATE) | (N_PCNT'(1) << PCNT_MULTI)
      | (N_PCNT'(1) << PCNT_REQ_PORT) | (N_PCNT'(1) << PCNT_DOMAIN) | (N_PCNT'(1) << PCNT_FUP_NO_RESP)
      | (N_PCNT'(1) << PCNT_EPOCH) | (N_PCNT'(1) << PCNT_SOF_BAD) | (N_PCNT'(1) << PCNT_RQ_FULL)
      | (N_PCNT'(1) << PCNT_RQ_SOF_BAD) | (N_PCNT'(1) << PCNT_RQ_LOOP) | (N_PCNT'(1) << PCNT_NO_FUP)
      | (N_PCNT'(1) << PCNT_FUP_ABANDONED) | (N_PCNT'(1) << PCNT_E2E_IGNORED)
      | (N_PCNT'(1) << PCNT_P2P_DELAY_RESP);

  // Counters that the requester moves
  localparam logic [N_PCNT-1:0] PCNT_REQUESTER = (N_PCNT'(1) << (PCNT_SOF_BAD + 1)) - N_PCNT'(1);

  // Own Pdelay_Req exchange
  typedef enum logic [2:0] {
    PREQ_IDLE  = 3'd0,
    PREQ_ASK   = 3'd1,
    PREQ_TAKEN = 3'd2,
    PREQ_OPEN  = 3'd3,
    PREQ_CLOSE = 3'd4,
    PREQ_EVAL  = 3'd5,
    PREQ_CALC  = 3'd6
  } preq_state_e;

  // Seconds of two times: equal, or the first one ahead or behind by one
  typedef struct packed {
    logic same;
    logic ahead;
    logic behind;
  } sec_rel_t;

  typedef struct packed {
    logic              mech;
    logic signed [7:0] log_interval;
    logic [31:0]       timeout;
  } pdelay_cfg_t;

  // Last released exchange, updated in one cycle with the sample
  typedef struct packed {
    ts_t                  t1;
    ts_t                  t2;
    ts_t                  t3;
    ts_t                  t4;
    ival_t                corr;
    ival_t                link;
    logic [PTP_SEQ_W-1:0] seq_id;
    logic [PORT_ID_W-1:0] responder;
  } pdelay_last_t;

  typedef struct packed {
    logic                         mech_cur;
    logic                         req_outstanding;
    logic                         sample_seen;
    logic [1:0]                   resp_waiting;
    pdelay_last_t                 last;
    logic [N_PCNT-1:0][CNT_W-1:0] cnt;
    logic                         evt_sample;
    logic                         evt_discard;
  } pdelay_sts_t;

endpackage
