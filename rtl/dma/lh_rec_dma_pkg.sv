// Types shared by the record writer's sub-modules
package lh_rec_dma_pkg;

  import lh_pkg::*;

  localparam int MAIN_DEPTH = 64;
  localparam int MAIN_COUNT_W = $clog2(MAIN_DEPTH + 1);
  localparam int TABLE_DEPTH = 8;
  localparam int SLOT_W = $clog2(TABLE_DEPTH);
  localparam int BEAT_W = $clog2(BURST_BEATS + 1);
  localparam int TRACK_DEPTH = MAX_DATA_BURSTS + MAX_WB_BURSTS;
  localparam int BEAT_SHIFT = $clog2(REC_BYTES);
  localparam logic [AXI_STRB_W-1:0] WB_STRB = 32'h00FF_0000;

  // Entry of the main record FIFO
  typedef struct packed {
    logic       loss;
    logic [1:0] src;
    rec_t       rec;
  } qent_t;

  localparam int QENT_W = $bits(qent_t);

  // Weight of one record or loss record per source, for loss accounting
  typedef logic [N_REC_SRC-1:0][CNT_W-1:0] weights_t;

  // One write in flight, in AW order
  typedef struct packed {
    logic                           wb;
    logic [SLOT_W-1:0]              slot;
    logic [BEAT_W-1:0]              beats;
    logic                           has_loss;
    logic [N_FEEDS-1:0][CNT_W-1:0]  mweight;
    logic [N_FEEDS-1:0][BEAT_W-1:0] hcount;
  } trk_t;

  // Write command waiting for its W beats
  typedef struct packed {
    logic              wb;
    logic [SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] beats;
    logic [31:0]       wb_count;
    logic [31:0]       wb_status;
  } wcmd_t;

  // Record weight: one, or the drop count a loss record carries
  function automatic logic [CNT_W-1:0] rec_weight(input logic loss, input logic [CNT_W-1:0] count);
    return loss ? count : CNT_W'(1);
  endfunction

  // Drop count field of a loss record
  localparam int LOSS_COUNT_LSB = $bits(rec_hdr_t);

  // Descriptor addresses. A ring index moves the address below bit RING_LOW_W only, so above that bit
  // the address is the base or the base plus one, and that increment is kept in a register.
  localparam int DESC_SHIFT = $clog2(DESC_BYTES);
  localparam int RING_LOW_W = 16 + DESC_SHIFT;
  localparam int RING_HI_W = AXI_ADDR_W - RING_LOW_W;

  function automatic logic [AXI_ADDR_W-1:0] desc_addr(input logic [AXI_ADDR_W-1:0] base,
                                                      input logic [RING_HI_W-1:0] base_hi_inc,
                                                      input logic [15:0] index);
    logic [RING_LOW_W:0] low;
    low = {1'b0, base[RING_LOW_W-1:0]} + {1'b0, index, DESC_SHIFT'(0)};
    return {(low[RING_LOW_W] ? base_hi_inc : base[AXI_ADDR_W-1:RING_LOW_W]), low[RING_LOW_W-1:0]};
  endfunction

endpackage
