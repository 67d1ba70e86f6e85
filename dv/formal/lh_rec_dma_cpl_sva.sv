// Concurrent assertions of the lh_rec_dma_cpl proof, for simulation
module lh_rec_dma_cpl_sva
  import lh_pkg::*;
  import lh_rec_dma_pkg::*;
#(
    parameter int LOG_DEPTH = TRACK_DEPTH,
    parameter int MAX_DATA  = MAX_DATA_BURSTS,
    parameter int MAX_WB    = MAX_WB_BURSTS
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_clear,
    input logic [AXI_ADDR_W-1:0] i_ring_base,
    input logic [ RING_HI_W-1:0] i_ring_hi_inc,
    input logic [          15:0] i_ring_mask,
    input logic                  i_alloc_valid,
    input logic                  i_alloc_bad,
    input logic [AXI_ADDR_W-1:0] i_alloc_addr,
    input logic [    SLOT_W-1:0] o_alloc_slot,
    input logic                  o_table_room,
    input logic                  i_issue_valid,
    input logic [    SLOT_W-1:0] i_issue_slot,
    input logic                  i_close_valid,
    input logic [    SLOT_W-1:0] i_close_slot,
    input logic                  i_close_timeout,
    input logic                  i_close_reset,
    input logic                  i_close_error,
    input logic                  o_wb_valid,
    input logic [AXI_ADDR_W-1:0] o_wb_addr,
    input logic [          31:0] o_wb_count,
    input logic [          31:0] o_wb_status,
    input logic                  i_wb_issue,
    input logic                  i_trk_valid,
    input trk_t                  i_trk,
    input logic                  i_axi_bvalid,
    input logic                  o_axi_bready,
    input logic [           1:0] i_axi_bresp,
    input logic                  o_b_data,
    input logic                  o_b_wb,
    input logic                  o_lost_valid,
    input weights_t              o_lost,
    input logic                  o_berr,
    input logic [AXI_ADDR_W-1:0] o_berr_addr,
    input logic [           1:0] o_berr_resp,
    input logic                  o_berr_wb,
    input logic [          15:0] o_head,
    input logic                  o_idle,
    input logic                  trk_fifo_push,
    input logic                  trk_fifo_ready,
    input logic                  trk_valid_r,
    input trk_t                  trk_head_r,
    input logic [AXI_ADDR_W-1:0] trk_addr_r,
    input logic                  credit,
    input logic                  werr_r,
    input logic [    SLOT_W:0]   alloc_ptr_r,
    input logic [    SLOT_W:0]   wb_ptr_r,
    input logic [    SLOT_W:0]   done_ptr_r,
    input logic [          15:0] wb_idx_r,
    input logic                  run_valid_r,
    input logic [    SLOT_W-1:0] run_slot_r,
    input weights_t              run_weight_r,
    input logic [          31:0] run_acked_r,
    input logic [TABLE_DEPTH-1:0] t_closed_r,
    input logic [TABLE_DEPTH-1:0] t_bad_r,
    input logic [TABLE_DEPTH-1:0] t_err_r,
    input logic [TABLE_DEPTH-1:0] t_loss_r,
    input logic [TABLE_DEPTH-1:0] t_timeout_r,
    input logic [TABLE_DEPTH-1:0] t_reset_r,
    input logic [AXI_ADDR_W-1:0] t_addr_r  [TABLE_DEPTH],
    input logic [          31:0] t_acked_r [TABLE_DEPTH],
    input logic [           5:0] t_out_r   [TABLE_DEPTH],
    input weights_t              t_weight_r[TABLE_DEPTH],
    input logic [$clog2(LOG_DEPTH)-1:0] log_count,
    input logic [$clog2(LOG_DEPTH-1)-1:0] log_rd_ptr,
    input trk_t                  log_entries[LOG_DEPTH-1]
);

  localparam int PTR_W = SLOT_W + 1;
  localparam int FIFO_DEPTH = LOG_DEPTH - 1;
  localparam int PEND_DEPTH = 16;
  localparam int SEQ_LEN = 1 + FIFO_DEPTH + PEND_DEPTH;

  logic restart;
  logic [15:0] lfsr_r;
  int unsigned bursts_credited;
  int unsigned bursts_lost;
  int unsigned buffers_written;
  int unsigned buffers_failed;

  assign restart = !i_rst_n || i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= 16'hC0DE;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
    end
  end

  // Ring size, a power of two that may change in a clear or reset cycle and while no buffer has been taken since
  logic        unused_r;
  logic [15:0] mask_r;
  logic [15:0] ring_mask;

  always_ff @(posedge i_clk) begin
    if (restart) begin
      unused_r <= 1'b1;
    end else if (i_alloc_valid) begin
      unused_r <= 1'b0;
    end
    if (unused_r) begin
      mask_r <= i_ring_mask;
    end
  end

  assign ring_mask = unused_r ? i_ring_mask : mask_r;

  a_mask_pow2 :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (i_ring_mask & (i_ring_mask + 1'b1)) == '0);
  a_mask_nonzero :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_ring_mask != '0);
  a_mask_kept :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !restart && !unused_r |-> i_ring_mask == mask_r);

  // Burst writer as the unit sees it
  logic b_fire;
  logic b_ok;
  logic open_r;
  logic [SLOT_W-1:0] open_slot_r;
  logic [5:0] data_out_r;
  logic [2:0] wb_out_r;
  logic [5:0] logged_r;
  logic [4:0] pend_count_r;
  logic pend_wb_r[PEND_DEPTH];
  logic [SLOT_W-1:0] pend_slot_r[PEND_DEPTH];
  logic issue_any;
  logic [SLOT_W-1:0] wb_slot;
  logic [SLOT_W-1:0] done_slot;

  assign b_fire = i_axi_bvalid && o_axi_bready;
  assign b_ok = (i_axi_bresp == 2'b00);
  assign issue_any = i_issue_valid || i_wb_issue;
  assign wb_slot = wb_ptr_r[SLOT_W-1:0];
  assign done_slot = done_ptr_r[SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_alloc_valid && !i_alloc_bad) begin
      open_r <= 1'b1;
    end else if (i_close_valid) begin
      open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      open_slot_r <= o_alloc_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_out_r <= '0;
      wb_out_r   <= '0;
      logged_r   <= '0;
    end else begin
      data_out_r <= data_out_r + 6'(i_issue_valid) - 6'(o_b_data);
      wb_out_r   <= wb_out_r + 3'(i_wb_issue) - 3'(o_b_wb);
      logged_r   <= logged_r + 6'(i_trk_valid) - 6'(b_fire);
    end
  end

  // Writes issued and not yet logged, in issue order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_count_r <= '0;
    end else begin
      pend_count_r <= pend_count_r + 5'(issue_any) - 5'(i_trk_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_trk_valid) begin
      for (int index = 0; index < PEND_DEPTH - 1; index++) begin
        pend_wb_r[index]   <= pend_wb_r[index+1];
        pend_slot_r[index] <= pend_slot_r[index+1];
      end
    end
    if (issue_any) begin
      pend_wb_r[int'(pend_count_r)-int'(i_trk_valid)]   <= i_wb_issue;
      pend_slot_r[int'(pend_count_r)-int'(i_trk_valid)] <= i_wb_issue ? wb_slot : i_issue_slot;
    end
  end

  // A buffer is taken only with room and none open, and bursts go to the open buffer
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !i_alloc_valid || (o_table_room && !open_r));
  a_issue_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !i_issue_valid || (open_r && i_issue_slot == open_slot_r));
  a_close_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !i_close_valid || (open_r && i_close_slot == open_slot_r));
  a_close_timeout :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !(i_close_timeout && (i_close_reset || i_close_error)));
  a_close_reason :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !(i_close_reset && i_close_error));
  a_wb_requested :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !i_wb_issue || o_wb_valid);
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !(i_issue_valid && i_wb_issue));

  // Outstanding bounds of the burst writer, from AW issue to B
  a_data_limit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !i_issue_valid || int'(data_out_r) < MAX_DATA);
  a_wb_limit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !i_wb_issue || int'(wb_out_r) < MAX_WB);
  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !issue_any || int'(pend_count_r) < PEND_DEPTH);

  // A write is logged after its issue and in issue order
  a_log_issued :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !i_trk_valid || pend_count_r != '0);
  a_log_kind :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_trk_valid |-> i_trk.wb == pend_wb_r[0]);
  a_log_slot :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_trk_valid && !i_trk.wb |-> i_trk.slot == pend_slot_r[0]);
  a_log_beats :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_trk_valid && !i_trk.wb |-> i_trk.beats != '0 && int'(i_trk.beats) <= BURST_BEATS);

  // B comes only for a logged write, as the last W beat is logged before it is presented
  a_b_logged :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !i_axi_bvalid || logged_r != '0);

  // A clear comes from a drained ring
  a_clear_drained :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_clear |-> !open_r && data_out_r == '0 && wb_out_r == '0 && pend_count_r == '0);
  a_clear_table :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_clear |-> alloc_ptr_r == done_ptr_r);
  a_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_clear |-> !i_alloc_valid && !issue_any && !i_close_valid && !i_trk_valid);

  // Data bursts issued to each buffer and not answered, and closed buffers
  logic [5:0] out_r[TABLE_DEPTH];
  logic [TABLE_DEPTH-1:0] closed_r;
  logic [PTR_W-1:0] live;
  logic [PTR_W-1:0] written;

  assign live = alloc_ptr_r - done_ptr_r;
  assign written = wb_ptr_r - done_ptr_r;

  // The buffer table's state goes in as arguments, so that assertions see it sampled
  function automatic logic [SLOT_W-1:0] pos(input logic [SLOT_W-1:0] slot, input logic [SLOT_W-1:0] done);
    return slot - done;
  endfunction

  function automatic logic is_live(input logic [SLOT_W-1:0] slot, input logic [SLOT_W-1:0] done,
                                   input logic [PTR_W-1:0] count);
    return PTR_W'(pos(slot, done)) < count;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < TABLE_DEPTH; slot++) begin
      if (!i_rst_n) begin
        out_r[slot] <= '0;
      end else begin
        out_r[slot] <= out_r[slot] + 6'(i_issue_valid && i_issue_slot == SLOT_W'(slot))
            - 6'(o_b_data && trk_head_r.slot == SLOT_W'(slot));
      end
      if (i_alloc_valid && o_alloc_slot == SLOT_W'(slot)) begin
        closed_r[slot] <= i_alloc_bad;
      end else if (i_close_valid && i_close_slot == SLOT_W'(slot)) begin
        closed_r[slot] <= 1'b1;
      end
    end
  end

  // Ring index of the next buffer taken
  logic [15:0] alloc_idx_r;

  always_ff @(posedge i_clk) begin
    if (restart) begin
      alloc_idx_r <= '0;
    end else if (i_alloc_valid) begin
      alloc_idx_r <= (alloc_idx_r + 1'b1) & ring_mask;
    end
  end

  logic run_live;

  assign run_live = run_valid_r && is_live(run_slot_r, done_slot, live);

  // Writes in flight in log order: the head, the log FIFO, then the writes not yet logged
  logic seq_valid[SEQ_LEN];
  logic seq_wb[SEQ_LEN];
  logic [SLOT_W-1:0] seq_slot[SEQ_LEN];
  trk_t seq_trk[SEQ_LEN];
  logic seq_ordered;
  logic seq_live;
  logic seq_beats_ok;
  logic seq_zero_credit;
  logic [5:0] seq_wbs;
  logic [5:0] seq_data[TABLE_DEPTH];
  logic [SLOT_W-1:0] last_pos;
  logic seen_data;

  always_comb begin
    seq_valid[0] = trk_valid_r;
    seq_trk[0] = trk_head_r;
    for (int index = 0; index < FIFO_DEPTH; index++) begin
      seq_valid[1+index] = index < int'(log_count);
      seq_trk[1+index] = log_entries[(int'(log_rd_ptr) + index) % FIFO_DEPTH];
    end
    for (int index = 0; index < PEND_DEPTH; index++) begin
      seq_valid[1+FIFO_DEPTH+index] = index < int'(pend_count_r);
      seq_trk[1+FIFO_DEPTH+index] = '0;
      seq_trk[1+FIFO_DEPTH+index].wb = pend_wb_r[index];
      seq_trk[1+FIFO_DEPTH+index].slot = pend_slot_r[index];
    end
    for (int index = 0; index < SEQ_LEN; index++) begin
      seq_wb[index] = seq_trk[index].wb;
      seq_slot[index] = seq_trk[index].slot;
    end

    seq_ordered = 1'b1;
    seq_live = 1'b1;
    seq_beats_ok = 1'b1;
    seq_zero_credit = 1'b1;
    seq_wbs = '0;
    seen_data = 1'b0;
    last_pos = '0;
    for (int slot = 0; slot < TABLE_DEPTH; slot++) begin
      seq_data[slot] = '0;
    end
    for (int index = 0; index < SEQ_LEN; index++) begin
      if (seq_valid[index]) begin
        if (seq_wb[index]) begin
          seq_wbs = seq_wbs + 1'b1;
        end else begin
          seq_data[seq_slot[index]] = seq_data[seq_slot[index]] + 1'b1;
          seq_live = seq_live && is_live(seq_slot[index], done_slot, live) && (PTR_W'(pos(seq_slot[index], done_slot)) >= written);
          seq_ordered = seq_ordered && (!seen_data || pos(seq_slot[index], done_slot) >= last_pos)
              && (!run_live || pos(seq_slot[index], done_slot) >= pos(run_slot_r, done_slot));
          if (!(run_valid_r && run_slot_r == seq_slot[index])) begin
            seq_zero_credit = seq_zero_credit && (t_acked_r[seq_slot[index]] == '0)
                && (t_weight_r[seq_slot[index]] == '0);
          end
          if (index <= FIFO_DEPTH) begin
            seq_beats_ok = seq_beats_ok && (seq_trk[index].beats != '0)
                && (int'(seq_trk[index].beats) <= BURST_BEATS);
          end
          seen_data = 1'b1;
          last_pos = pos(seq_slot[index], done_slot);
        end
      end
    end
  end

  // Per buffer: outstanding bursts, closing and credits
  logic slots_out;
  logic slots_closed;
  logic slots_credit;

  always_comb begin
    slots_out = 1'b1;
    slots_closed = 1'b1;
    slots_credit = 1'b1;
    for (int slot = 0; slot < TABLE_DEPTH; slot++) begin
      slots_out = slots_out && (out_r[slot] == seq_data[slot]) && (out_r[slot] == '0 || is_live(SLOT_W'(slot), done_slot, live));
      if (is_live(SLOT_W'(slot), done_slot, live)) begin
        slots_out = slots_out && (t_out_r[slot] == out_r[slot]);
        slots_closed = slots_closed && (t_closed_r[slot] == closed_r[slot])
            && (closed_r[slot] || (open_r && open_slot_r == SLOT_W'(slot)))
            && (PTR_W'(pos(SLOT_W'(slot), done_slot)) >= written || (closed_r[slot] && out_r[slot] == '0));
        if (!(run_live && pos(SLOT_W'(slot), done_slot) <= pos(run_slot_r, done_slot))) begin
          slots_credit = slots_credit && (t_acked_r[slot] == '0) && (t_weight_r[slot] == '0);
        end
      end
    end
  end

  // Bounds
  a_log_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !trk_fifo_push || trk_fifo_ready);
  a_counts :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      int'(data_out_r) <= MAX_DATA && int'(wb_out_r) <= MAX_WB && int'(pend_count_r) <= PEND_DEPTH
      && int'(log_count) <= FIFO_DEPTH);
  a_log_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      6'(log_count) + 6'(trk_valid_r) == logged_r);
  a_bready :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_axi_bready == (logged_r != '0));
  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      7'(logged_r) + 7'(pend_count_r) == 7'(data_out_r) + 7'(wb_out_r));
  a_table_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      live <= PTR_W'(TABLE_DEPTH));
  a_written_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      written <= live);
  a_wb_out :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      PTR_W'(wb_out_r) == written);
  a_table_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_table_room == (live != PTR_W'(TABLE_DEPTH)));
  a_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_idle == (live == '0 && logged_r == '0));
  a_seq_wbs :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      seq_wbs == 6'(wb_out_r));
  a_seq_live :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      seq_live && seq_beats_ok && (log_count == '0 || trk_valid_r));
  a_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !open_r || (is_live(open_slot_r, done_slot, live) && pos(open_slot_r, done_slot) == SLOT_W'(live - 1'b1) && !closed_r[open_slot_r]));
  a_slots_out :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      slots_out);
  a_slots_closed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      slots_closed);
  a_ring_alloc :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      alloc_idx_r == ((o_head + 16'(live)) & ring_mask));
  a_ring_wb :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      wb_idx_r == ((o_head + 16'(written)) & ring_mask));
  a_ring_head :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_head == (o_head & ring_mask));
  a_unused_empty :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      unused_r |-> alloc_ptr_r == '0 && wb_ptr_r == '0 && done_ptr_r == '0 && o_head == '0 && wb_idx_r == '0
      && alloc_idx_r == '0 && !open_r);

  // Credits in one run per buffer
  a_seq_ordered :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      seq_ordered);
  a_zero_credit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      seq_zero_credit);
  a_slots_credit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      slots_credit);
  a_run :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !run_valid_r || (run_acked_r == t_acked_r[run_slot_r] && run_weight_r == t_weight_r[run_slot_r]));
  a_head_run :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !(trk_valid_r && !trk_head_r.wb) || (run_valid_r && run_slot_r == trk_head_r.slot));
  a_head_addr :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !(trk_valid_r && !trk_head_r.wb) || trk_addr_r == t_addr_r[trk_head_r.slot]);

  // Kinds of the writes issued and not answered, in issue order, so that each B can be checked against
  // the oldest. With one AXI ID the memory answers in AW order, and AW order is issue order.
  localparam int ORDER_DEPTH = MAX_DATA + MAX_WB;
  localparam int ORDER_W = $clog2(ORDER_DEPTH + 1);

  logic order_wb_r[ORDER_DEPTH];
  logic [ORDER_W-1:0] order_count_r;
  logic [ORDER_W-1:0] order_seen;
  logic order_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_count_r <= '0;
    end else begin
      order_count_r <= order_count_r + ORDER_W'(issue_any) - ORDER_W'(b_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < ORDER_DEPTH; index++) begin
      if (b_fire) begin
        if (index < ORDER_DEPTH - 1) begin
          order_wb_r[index] <= order_wb_r[index+1];
        end
        if (issue_any && index == int'(order_count_r) - 1) begin
          order_wb_r[index] <= i_wb_issue;
        end
      end else if (issue_any && index == int'(order_count_r)) begin
        order_wb_r[index] <= i_wb_issue;
      end
    end
  end

  // The log and the writes not yet logged hold the same kinds in the same order
  always_comb begin
    order_seen  = '0;
    order_match = 1'b1;
    for (int index = 0; index < SEQ_LEN; index++) begin
      if (seq_valid[index]) begin
        order_match = order_match && (int'(order_seen) < ORDER_DEPTH)
            && (seq_wb[index] == order_wb_r[ORDER_W'(order_seen)]);
        order_seen = order_seen + 1'b1;
      end
    end
  end

  // Every B handshake is decoded as one response, of the kind of the oldest write
  a_b_one :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(o_b_data && o_b_wb));
  a_b_fire :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (o_b_data || o_b_wb) == b_fire);
  a_b_kind :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) b_fire |-> o_b_wb == order_wb_r[0]);
  a_b_data_out :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_b_data |-> data_out_r != '0);
  a_b_wb_out :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_b_wb |-> wb_out_r != '0);
  a_order_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      int'(order_count_r) == int'(data_out_r) + int'(wb_out_r));
  a_order_seq :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) order_match && order_seen == order_count_r);

  // Sticky write error as the specification gives it
  logic werr_model_r;

  always_ff @(posedge i_clk) begin
    if (restart) begin
      werr_model_r <= 1'b0;
    end else if (b_fire && !b_ok) begin
      werr_model_r <= 1'b1;
    end
  end

  a_werr :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      werr_r == werr_model_r);

  // Followed data burst, picked by the LFSR as it is logged and again once it is answered
  logic burst_r;
  trk_t burst_trk_r;
  logic [5:0] burst_ahead_r;
  logic burst_answer;
  logic burst_lost_r;
  logic burst_err_r;
  logic [AXI_ADDR_W-1:0] burst_err_addr_r;
  logic [1:0] burst_resp_r;
  weights_t burst_weight;

  assign burst_answer = burst_r && (burst_ahead_r == '0) && b_fire;

  always_comb begin
    for (int source = 0; source < N_FEEDS; source++) begin
      burst_weight[source] = burst_trk_r.mweight[source];
      burst_weight[N_FEEDS+source] = CNT_W'(burst_trk_r.hcount[source]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_r <= 1'b0;
    end else if (burst_answer) begin
      burst_r <= 1'b0;
    end else if (!burst_r && lfsr_r[0] && i_trk_valid && !i_trk.wb) begin
      burst_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!burst_r) begin
      burst_trk_r   <= i_trk;
      burst_ahead_r <= logged_r - 6'(b_fire);
    end else if (b_fire) begin
      burst_ahead_r <= burst_ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    burst_lost_r     <= i_rst_n && burst_answer && !credit;
    burst_err_r      <= i_rst_n && burst_answer && !b_ok;
    burst_err_addr_r <= t_addr_r[burst_trk_r.slot] + AXI_ADDR_W'(t_acked_r[burst_trk_r.slot]);
    burst_resp_r     <= i_axi_bresp;
  end

  logic burst_in_log;

  always_comb begin
    burst_in_log = 1'b0;
    for (int index = 0; index <= FIFO_DEPTH; index++) begin
      if (index == int'(burst_ahead_r)) begin
        burst_in_log = seq_valid[index] && (seq_trk[index] == burst_trk_r);
      end
    end
  end

  // The burst waits in the log behind the writes logged before it
  a_burst_kept :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !burst_r || (burst_ahead_r < logged_r && burst_in_log && !burst_trk_r.wb));

  // Its B is taken against it alone, and credits only without an error so far
  a_burst_b :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      burst_answer |-> o_b_data && !o_b_wb && trk_head_r == burst_trk_r);
  a_burst_credit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      burst_answer |-> credit == (b_ok && !werr_model_r));

  // An uncredited burst is counted lost with its weights
  a_burst_lost :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      burst_lost_r |-> o_lost_valid && o_lost == burst_weight);
  a_burst_err :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      burst_err_r |-> o_berr && !o_berr_wb && o_berr_resp == burst_resp_r && o_berr_addr == burst_err_addr_r);

  // Followed buffer, picked by the LFSR as it is taken and again once its write-back is answered
  logic buffer_r;
  logic [SLOT_W-1:0] buffer_slot_r;
  logic [15:0] buffer_idx_r;
  logic [AXI_ADDR_W-1:0] buffer_addr_r;
  logic [3:0] buffer_wb_ahead_r;
  logic [3:0] buffer_done_ahead_r;
  logic buffer_written_r;
  logic [31:0] buffer_bytes_r;
  weights_t buffer_weight_r;
  logic [31:0] buffer_status_r;
  logic buffer_burst;
  logic buffer_wb;
  logic buffer_done;
  logic buffer_done_r;
  logic buffer_lost_r;
  logic buffer_err_r;
  logic [15:0] buffer_next_idx_r;
  logic [AXI_ADDR_W-1:0] buffer_desc_r;
  weights_t credit_weight;

  assign buffer_burst = buffer_r && o_b_data && trk_head_r.slot == buffer_slot_r;
  assign buffer_wb = buffer_r && !buffer_written_r && (buffer_wb_ahead_r == '0) && i_wb_issue;
  assign buffer_done = buffer_r && (buffer_done_ahead_r == '0) && o_b_wb;

  always_comb begin
    for (int source = 0; source < N_FEEDS; source++) begin
      credit_weight[source] = trk_head_r.mweight[source];
      credit_weight[N_FEEDS+source] = CNT_W'(trk_head_r.hcount[source]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_r <= 1'b0;
    end else if (buffer_done) begin
      buffer_r <= 1'b0;
    end else if (!buffer_r && lfsr_r[1] && i_alloc_valid) begin
      buffer_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!buffer_r) begin
      buffer_slot_r       <= o_alloc_slot;
      buffer_idx_r        <= alloc_idx_r;
      buffer_addr_r       <= i_alloc_addr;
      buffer_wb_ahead_r   <= 4'(live - written) - 4'(i_wb_issue);
      buffer_done_ahead_r <= 4'(live) - 4'(o_b_wb);
      buffer_written_r    <= 1'b0;
      buffer_bytes_r      <= '0;
      buffer_weight_r     <= '0;
      buffer_status_r     <= '0;
      buffer_status_r[DESC_ST_DONE] <= 1'b1;
      buffer_status_r[DESC_ST_BAD]  <= i_alloc_bad;
    end else begin
      if (i_wb_issue && buffer_wb_ahead_r != '0) begin
        buffer_wb_ahead_r <= buffer_wb_ahead_r - 1'b1;
      end
      if (o_b_wb) begin
        buffer_done_ahead_r <= buffer_done_ahead_r - 1'b1;
      end
      if (buffer_wb) begin
        buffer_written_r <= 1'b1;
      end
      if (i_close_valid && i_close_slot == buffer_slot_r) begin
        buffer_status_r[DESC_ST_TIMEOUT] <= i_close_timeout;
        buffer_status_r[DESC_ST_RESET]   <= i_close_reset;
        if (i_close_error) begin
          buffer_status_r[DESC_ST_ERROR] <= 1'b1;
        end
      end
      if (buffer_burst) begin
        if (b_ok && !werr_model_r) begin
          buffer_bytes_r  <= buffer_bytes_r + (32'(trk_head_r.beats) << BEAT_SHIFT);
          for (int source = 0; source < N_REC_SRC; source++) begin
            buffer_weight_r[source] <= buffer_weight_r[source] + credit_weight[source];
          end
          if (trk_head_r.has_loss) begin
            buffer_status_r[DESC_ST_LOSS] <= 1'b1;
          end
        end else begin
          buffer_status_r[DESC_ST_ERROR] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    buffer_done_r     <= i_rst_n && buffer_done;
    buffer_lost_r     <= i_rst_n && buffer_done && !b_ok;
    buffer_err_r      <= i_rst_n && buffer_done && !b_ok;
    buffer_next_idx_r <= (buffer_idx_r + 1'b1) & ring_mask;
    buffer_desc_r     <= desc_addr(i_ring_base, i_ring_hi_inc, buffer_idx_r);
  end

  // Where the followed buffer sits, and what the table holds for it
  a_buffer_live :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_r |-> is_live(buffer_slot_r, done_slot, live) && 4'(pos(buffer_slot_r, done_slot)) == buffer_done_ahead_r);
  a_buffer_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_r |-> buffer_written_r == (PTR_W'(pos(buffer_slot_r, done_slot)) < written) && (buffer_written_r || buffer_wb_ahead_r == 4'(PTR_W'(pos(buffer_slot_r, done_slot)) - written)));
  a_buffer_idx :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_r |-> buffer_idx_r == ((o_head + 16'(pos(buffer_slot_r, done_slot))) & ring_mask));
  a_buffer_credit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_r |-> t_acked_r[buffer_slot_r] == buffer_bytes_r && t_weight_r[buffer_slot_r] == buffer_weight_r && t_addr_r[buffer_slot_r] == buffer_addr_r);
  a_buffer_flags :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_r |-> t_err_r[buffer_slot_r] == buffer_status_r[DESC_ST_ERROR] && t_loss_r[buffer_slot_r] == buffer_status_r[DESC_ST_LOSS] && t_bad_r[buffer_slot_r] == buffer_status_r[DESC_ST_BAD] && t_timeout_r[buffer_slot_r] == buffer_status_r[DESC_ST_TIMEOUT] && t_reset_r[buffer_slot_r] == buffer_status_r[DESC_ST_RESET] && buffer_status_r[DESC_ST_DONE] && buffer_status_r[31:DESC_ST_RESET+1] == '0);
  a_buffer_closed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_r |-> !buffer_status_r[DESC_ST_BAD] || closed_r[buffer_slot_r]);
  a_buffer_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_r |-> !(buffer_written_r && i_wb_issue && wb_slot == buffer_slot_r));
  a_buffer_used :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) buffer_r |-> !unused_r);

  // Written back in its ring place, once closed and every burst into it answered
  a_wb_slot :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_wb |-> wb_slot == buffer_slot_r);
  a_wb_ready :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_wb |-> closed_r[buffer_slot_r] && out_r[buffer_slot_r] == '0);
  a_wb_addr :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_wb |-> o_wb_addr == desc_addr(i_ring_base, i_ring_hi_inc, buffer_idx_r));
  a_wb_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_wb |-> o_wb_count == buffer_bytes_r);
  a_wb_status :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_wb |-> o_wb_status == buffer_status_r);
  a_wb_other :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (buffer_r && i_wb_issue && !buffer_wb) |-> wb_slot != buffer_slot_r);

  // Its write-back's B advances the head past it, and an error loses its credited records
  a_done_written :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_done |-> buffer_written_r && trk_head_r.wb);
  a_done_head :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_done_r |-> o_head == buffer_next_idx_r);
  a_done_lost :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_lost_r |-> o_lost_valid && o_lost == buffer_weight_r);
  a_done_err :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      buffer_err_r |-> o_berr && o_berr_wb && o_berr_addr == buffer_desc_r);





  // Followed items seen through, for the test's closing check
  initial begin
    bursts_credited = 0;
    bursts_lost = 0;
    buffers_written = 0;
    buffers_failed = 0;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && burst_answer && credit) begin
      bursts_credited <= bursts_credited + 1;
    end
    if (i_rst_n && burst_answer && !credit) begin
      bursts_lost <= bursts_lost + 1;
    end
    if (i_rst_n && buffer_wb && buffer_bytes_r != '0) begin
      buffers_written <= buffers_written + 1;
    end
    if (i_rst_n && buffer_wb && buffer_status_r[DESC_ST_ERROR]) begin
      buffers_failed <= buffers_failed + 1;
    end
  end

endmodule

bind lh_rec_dma_cpl lh_rec_dma_cpl_sva #(
    .LOG_DEPTH(LOG_DEPTH)
) u_sva (
    .*,
    .log_count  (u_track.count_r),
    .log_rd_ptr (u_track.rd_ptr_r),
    .log_entries(u_track.entries_r)
);
