// Pairing table types of the A/B matcher
package lh_match_pkg;

  import lh_pkg::*;

  localparam int SEQ_HI_W = SEQ_W - WINDOW_W;
  localparam int SEC_LO_W = 8;
  localparam int EPOCH_W = 4;
  localparam int NS_W = 30;

  // Age-out on the elapsed count, in slots of 1,024 ns. The install slot is count[21:10], and the
  // age-out time is clamped to 2^21 - 1 ns, so that every wait below 2^12 slots compares exactly.
  localparam int SLOT_LO = 10;
  localparam int SLOT_W = 12;
  localparam int AGE_CLAMP_W = SLOT_LO + SLOT_W - 1;
  localparam int THRESHOLD_W = SLOT_W - 1;

  // The scrubber runs only while the record FIFO and our own pipeline hold fewer records than this
  localparam int SCRUB_GATE = MATCH_FIFO_DEPTH / 2;

  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'b00,
    SLOT_PENDING = 2'b01,
    SLOT_PAIRED  = 2'b10
  } slot_state_e;

  // Payload word of one slot
  typedef struct packed {
    logic [SEQ_HI_W-1:0] seq_hi;
    line_e               line;
    logic                winner;
    rlat_t               latency;
    logic                lat_valid;
    stamp_flags_t        flags;
    logic [EPOCH_W-1:0]  epoch;
    logic [SEC_LO_W-1:0] sec_lo;
    logic [NS_W-1:0]     ns;
    logic [15:0]         subns;
    logic [SLOT_W-1:0]   installed;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // Slot write from the resolve stage
  typedef struct packed {
    logic                en;
    logic [WINDOW_W-1:0] idx;
    slot_state_e         state;
    entry_t              entry;
  } slot_wr_t;

  // Record asked for by a resolved operation
  typedef enum logic [1:0] {
    RK_NONE       = 2'd0,
    RK_PAIR       = 2'd1,
    RK_SOLO_MSG   = 2'd2,
    RK_SOLO_ENTRY = 2'd3
  } rec_kind_e;

  typedef struct packed {
    rec_kind_e           kind;
    solo_reason_e        reason;
    logic [WINDOW_W-1:0] idx;
    entry_t              entry;
    smsg_t               msg;
  } rec_req_t;

  // One message as the record stage sees it, with full seconds
  typedef struct packed {
    line_e              line;
    logic [SEQ_W-1:0]   seq;
    ts_t                stamp;
    logic [EPOCH_W-1:0] epoch;
    rlat_t              latency;
    logic               lat_valid;
    logic               winner;
    stamp_flags_t       flags;
    logic               exact;
  } rec_msg_t;

endpackage
