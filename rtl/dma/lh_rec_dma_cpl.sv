// Buffer completion: a table of the buffers taken from the ring, oldest first, and the B channel.
// Every B response is matched to the write logged in AW order. Data responses credit bytes and record
// weights to their buffer until the first write error, after which they only count as lost. A closed
// buffer with no data burst left is written back in ring order, and its B response advances the head.
module lh_rec_dma_cpl
  import lh_pkg::*;
  import lh_rec_dma_pkg::*;
#(
    // Writes the log can hold, smaller only in the formal proof and the layout of the whole record writer
    parameter int LOG_DEPTH = TRACK_DEPTH
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic     [AXI_ADDR_W-1:0] i_ring_base,
    input  logic     [ RING_HI_W-1:0] i_ring_hi_inc,
    input  logic     [          15:0] i_ring_mask,
    input  logic     [           7:0] i_irq_count,
    input  logic     [          31:0] i_irq_time,
    // Table updates from the burst writer
    input  logic                      i_alloc_valid,
    input  logic                      i_alloc_bad,
    input  logic                      i_alloc_irq,
    input  logic     [AXI_ADDR_W-1:0] i_alloc_addr,
    output logic     [    SLOT_W-1:0] o_alloc_slot,
    output logic                      o_table_room,
    input  logic                      i_issue_valid,
    input  logic     [    SLOT_W-1:0] i_issue_slot,
    input  logic                      i_close_valid,
    input  logic     [    SLOT_W-1:0] i_close_slot,
    input  logic                      i_close_timeout,
    input  logic                      i_close_reset,
    input  logic                      i_close_error,
    output logic                      o_wb_valid,
    output logic     [AXI_ADDR_W-1:0] o_wb_addr,
    output logic     [          31:0] o_wb_count,
    output logic     [          31:0] o_wb_status,
    input  logic                      i_wb_issue,
    input  logic                      i_trk_valid,
    input  trk_t                      i_trk,
    // B channel
    input  logic                      i_axi_bvalid,
    output logic                      o_axi_bready,
    input  logic     [           1:0] i_axi_bresp,
    output logic                      o_b_data,
    output logic                      o_b_wb,
    // Accounting and status
    output logic                      o_lost_valid,
    output weights_t                  o_lost,
    output logic                      o_berr,
    output logic     [AXI_ADDR_W-1:0] o_berr_addr,
    output logic     [           1:0] o_berr_resp,
    output logic                      o_berr_wb,
    output logic     [          15:0] o_head,
    output logic                      o_evt_done,
    output logic     [     CNT_W-1:0] o_cnt_records,
    output logic     [     CNT_W-1:0] o_cnt_completions,
    output logic     [     CNT_W-1:0] o_cnt_bad_desc,
    output logic     [     CNT_W-1:0] o_cnt_bresp_err,
    output logic                      o_idle
);

  localparam int PTR_W = SLOT_W + 1;
  localparam int OUT_W = 6;

  // Buffer table
  logic [TABLE_DEPTH-1:0] t_closed_r;
  logic [TABLE_DEPTH-1:0] t_bad_r;
  logic [TABLE_DEPTH-1:0] t_irq_r;
  logic [TABLE_DEPTH-1:0] t_err_r;
  logic [TABLE_DEPTH-1:0] t_loss_r;
  logic [TABLE_DEPTH-1:0] t_timeout_r;
  logic [TABLE_DEPTH-1:0] t_reset_r;
  logic [AXI_ADDR_W-1:0] t_addr_r[TABLE_DEPTH];
  logic [31:0] t_acked_r[TABLE_DEPTH];
  logic [OUT_W-1:0] t_out_r[TABLE_DEPTH];
  weights_t t_weight_r[TABLE_DEPTH];

  logic [PTR_W-1:0] alloc_ptr_r;
  logic [PTR_W-1:0] wb_ptr_r;
  logic [PTR_W-1:0] done_ptr_r;
  logic [15:0] wb_idx_r;
  logic [15:0] head_r;
  logic werr_r;

  // Write log, a FIFO behind a head register
  logic trk_fifo_push;
  logic trk_fifo_ready;
  logic trk_fifo_valid;
  logic trk_fifo_pop;
  trk_t trk_fifo_head;
  // The log's fill level is only checked through its ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(LOG_DEPTH)-1:0] trk_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic trk_load;
  logic trk_bypass;
  logic trk_valid_r;
  trk_t trk_head_r;

  logic b_fire;
  logic b_ok;
  logic b_data;
  logic b_wb;
  logic credit;
  logic [SLOT_W-1:0] b_slot;
  logic [SLOT_W-1:0] done_slot;
  logic [SLOT_W-1:0] wb_slot;
  weights_t trk_weight;
  weights_t credit_base;
  weights_t credit_weight;
  logic [31:0] acked_base;
  logic [31:0] credit_acked;
  logic run_valid_r;
  logic run_valid_now;
  logic [SLOT_W-1:0] run_slot_r;
  logic [SLOT_W-1:0] run_slot_now;
  logic run_restart;
  weights_t run_weight_r;
  logic [31:0] run_acked_r;
  logic trk_next_data;
  logic [SLOT_W-1:0] trk_next_slot;
  logic [AXI_ADDR_W-1:0] trk_addr_r;

  logic [7:0] irq_pending_r;
  logic [31:0] irq_timer_r;
  logic [7:0] irq_threshold;
  logic irq_fire;
  logic irq_by_count;

  logic [31:0] berr_hi_r;
  logic berr_carry_r;
  logic [31:0] berr_lo_r;
  logic [32:0] burst_lo;
  logic [AXI_ADDR_W-1:0] head_addr;

  logic [CNT_W-1:0] cnt_records_r;
  logic credit_r;
  logic [BEAT_W-1:0] credit_beats_r;
  logic [CNT_W-1:0] cnt_completions_r;
  logic [CNT_W-1:0] cnt_bad_desc_r;
  logic [CNT_W-1:0] cnt_bresp_err_r;

  // The B response logic works from the head register alone, because the log's read mux is too slow
  // to sit in front of the table update. A write logged into an empty log goes straight to the head.
  assign trk_load = !trk_valid_r || b_fire;
  assign trk_bypass = trk_load && !trk_fifo_valid;
  assign trk_fifo_push = i_trk_valid && !trk_bypass;
  assign trk_fifo_pop = trk_load && trk_fifo_valid;

  // The B response decides late in the cycle whether a write goes into the log, so the log is a queue
  // whose push moves only its pointers
  lh_fifo #(
      .WIDTH    ($bits(trk_t)),
      .DEPTH    (LOG_DEPTH - 1),
      .LATE_PUSH(1'b1)
  ) u_track (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(trk_fifo_push),
      .o_ready(trk_fifo_ready),
      .i_data (i_trk),
      .o_valid(trk_fifo_valid),
      .i_ready(trk_fifo_pop),
      .o_data (trk_fifo_head),
      .o_count(trk_fifo_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_valid_r <= 1'b0;
    end else if (trk_load) begin
      trk_valid_r <= trk_fifo_valid || i_trk_valid;
    end
  end

  // The head write's buffer address is read from the table as the head loads. A buffer is taken
  // before any burst into it is logged and keeps its address until its write-back is answered.
  assign trk_next_slot = trk_fifo_valid ? trk_fifo_head.slot : i_trk.slot;

  always_ff @(posedge i_clk) begin
    if (trk_load) begin
      trk_head_r <= trk_fifo_valid ? trk_fifo_head : i_trk;
      trk_addr_r <= t_addr_r[trk_next_slot];
    end
  end

  // B response decode
  assign o_axi_bready = trk_valid_r;
  assign b_fire = i_axi_bvalid && trk_valid_r;
  assign b_ok = (i_axi_bresp == 2'b00);
  assign b_data = b_fire && !trk_head_r.wb;
  assign b_wb = b_fire && trk_head_r.wb;
  assign credit = b_data && b_ok && !werr_r;
  assign b_slot = trk_head_r.slot;
  assign done_slot = done_ptr_r[SLOT_W-1:0];
  assign wb_slot = wb_ptr_r[SLOT_W-1:0];
  assign o_b_data = b_data;
  assign o_b_wb = b_wb;

  always_comb begin
    for (int source = 0; source < N_FEEDS; source++) begin
      trk_weight[source] = trk_head_r.mweight[source];
      trk_weight[N_FEEDS+source] = CNT_W'(trk_head_r.hcount[source]);
    end
  end

  // Shared adders for the buffer being credited
  assign credit_acked = acked_base + (32'(trk_head_r.beats) << BEAT_SHIFT);
  always_comb begin
    for (int source = 0; source < N_REC_SRC; source++) begin
      credit_weight[source] = credit_base[source] + trk_weight[source];
    end
  end

  // The byte count and weights of the buffer being credited are kept in run registers beside the
  // table, because the table's read mux is too slow to sit in front of the adds. Buffers take their
  // bursts one after another and B responses come in AW order, so the credits of a buffer come in one
  // run. When a data write becomes the head, the run goes on if it is of the same buffer, and else
  // restarts from zero, which a buffer holds from the time it is taken until its run starts.
  assign credit_base = run_weight_r;
  assign acked_base = run_acked_r;

  assign run_valid_now = credit
      || (run_valid_r && !(i_alloc_valid && (alloc_ptr_r[SLOT_W-1:0] == run_slot_r)));
  assign run_slot_now = credit ? b_slot : run_slot_r;
  assign trk_next_data = trk_fifo_valid ? !trk_fifo_head.wb : (i_trk_valid && !i_trk.wb);
  assign run_restart = trk_load && trk_next_data
      && !(run_valid_now && (run_slot_now == trk_next_slot));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
    end else begin
      run_valid_r <= run_valid_now || run_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_restart) begin
      run_slot_r   <= trk_next_slot;
      run_weight_r <= '0;
      run_acked_r  <= '0;
    end else if (credit) begin
      run_slot_r   <= b_slot;
      run_weight_r <= credit_weight;
      run_acked_r  <= credit_acked;
    end
  end

  // Table entries
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < TABLE_DEPTH; entry++) begin
      if (i_alloc_valid && (alloc_ptr_r[SLOT_W-1:0] == SLOT_W'(entry))) begin
        t_closed_r[entry]  <= i_alloc_bad;
        t_bad_r[entry]     <= i_alloc_bad;
        t_irq_r[entry]     <= i_alloc_irq;
        t_err_r[entry]     <= 1'b0;
        t_loss_r[entry]    <= 1'b0;
        t_timeout_r[entry] <= 1'b0;
        t_reset_r[entry]   <= 1'b0;
        t_addr_r[entry]    <= i_alloc_addr;
        t_acked_r[entry]   <= '0;
        t_out_r[entry]     <= '0;
        t_weight_r[entry]  <= '0;
      end else begin
        if (i_close_valid && (i_close_slot == SLOT_W'(entry))) begin
          t_closed_r[entry]  <= 1'b1;
          t_timeout_r[entry] <= i_close_timeout;
          t_reset_r[entry]   <= i_close_reset;
          if (i_close_error) begin
            t_err_r[entry] <= 1'b1;
          end
        end
        t_out_r[entry] <= t_out_r[entry]
            + OUT_W'(i_issue_valid && (i_issue_slot == SLOT_W'(entry)))
            - OUT_W'(b_data && (b_slot == SLOT_W'(entry)));
        if (b_data && (b_slot == SLOT_W'(entry))) begin
          if (credit) begin
            t_acked_r[entry]  <= credit_acked;
            t_weight_r[entry] <= credit_weight;
            if (trk_head_r.has_loss) begin
              t_loss_r[entry] <= 1'b1;
            end
          end else begin
            t_err_r[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Table pointers, head and the sticky write error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      alloc_ptr_r <= '0;
      wb_ptr_r    <= '0;
      done_ptr_r  <= '0;
      wb_idx_r    <= '0;
      head_r      <= '0;
      werr_r      <= 1'b0;
    end else begin
      if (i_alloc_valid) begin
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end
      if (i_wb_issue) begin
        wb_ptr_r <= wb_ptr_r + 1'b1;
        wb_idx_r <= (wb_idx_r + 1'b1) & i_ring_mask;
      end
      if (b_wb) begin
        done_ptr_r <= done_ptr_r + 1'b1;
        head_r <= (head_r + 1'b1) & i_ring_mask;
      end
      if (b_fire && !b_ok) begin
        werr_r <= 1'b1;
      end
    end
  end

  assign o_alloc_slot = alloc_ptr_r[SLOT_W-1:0];
  assign o_table_room = ((alloc_ptr_r - done_ptr_r) != PTR_W'(TABLE_DEPTH));

  // Write-back request for the oldest buffer not yet written back
  assign o_wb_valid = (wb_ptr_r != alloc_ptr_r) && t_closed_r[wb_slot] && (t_out_r[wb_slot] == '0);
  assign o_wb_addr = desc_addr(i_ring_base, i_ring_hi_inc, wb_idx_r);
  assign o_wb_count = t_acked_r[wb_slot];
  always_comb begin
    o_wb_status = '0;
    o_wb_status[DESC_ST_DONE] = 1'b1;
    o_wb_status[DESC_ST_ERROR] = t_err_r[wb_slot];
    o_wb_status[DESC_ST_LOSS] = t_loss_r[wb_slot];
    o_wb_status[DESC_ST_BAD] = t_bad_r[wb_slot];
    o_wb_status[DESC_ST_TIMEOUT] = t_timeout_r[wb_slot];
    o_wb_status[DESC_ST_RESET] = t_reset_r[wb_slot];
  end

  // Lost records, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lost_valid <= 1'b0;
    end else begin
      o_lost_valid <= (b_data && !credit) || (b_wb && !b_ok);
    end
  end

  always_ff @(posedge i_clk) begin
    o_lost <= b_data ? trk_weight : t_weight_r[done_slot];
  end

  // Error report, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_berr <= 1'b0;
    end else begin
      o_berr <= b_fire && !b_ok;
    end
  end

  // Address of the failed write. For a data burst the lower half is added in the response cycle and
  // the carry goes into the upper half in the next, because a 64-bit carry chain does not fit in one.
  assign burst_lo  = {1'b0, trk_addr_r[31:0]} + {1'b0, acked_base};
  assign head_addr = desc_addr(i_ring_base, i_ring_hi_inc, head_r);

  always_ff @(posedge i_clk) begin
    if (b_fire && !b_ok) begin
      o_berr_resp <= i_axi_bresp;
      o_berr_wb   <= trk_head_r.wb;
      if (trk_head_r.wb) begin
        berr_hi_r    <= head_addr[AXI_ADDR_W-1:32];
        berr_carry_r <= 1'b0;
        berr_lo_r    <= head_addr[31:0];
      end else begin
        berr_hi_r    <= trk_addr_r[AXI_ADDR_W-1:32];
        berr_carry_r <= burst_lo[32];
        berr_lo_r    <= burst_lo[31:0];
      end
    end
  end

  assign o_berr_addr = {berr_hi_r + 32'(berr_carry_r), berr_lo_r};

  // Interrupt moderation. The count is compared in every cycle, so lowering IRQ_COUNT below the pending
  // count pulses at once instead of waiting for the next response.
  assign irq_threshold = (i_irq_count == '0) ? 8'd1 : i_irq_count;
  assign irq_by_count = (b_wb && (((irq_pending_r + 1'b1) >= irq_threshold) || t_irq_r[done_slot]))
      || (irq_pending_r >= irq_threshold);
  assign irq_fire = irq_by_count
      || ((irq_pending_r != '0) && (i_irq_time != '0) && (irq_timer_r >= i_irq_time));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_pending_r <= '0;
      irq_timer_r   <= '0;
      o_evt_done    <= 1'b0;
    end else begin
      o_evt_done <= irq_fire;
      if (irq_fire) begin
        irq_pending_r <= '0;
        irq_timer_r   <= '0;
      end else begin
        if (b_wb) begin
          irq_pending_r <= irq_pending_r + 1'b1;
        end
        if (irq_pending_r != '0) begin
          irq_timer_r <= irq_timer_r + 1'b1;
        end
      end
    end
  end

  // Counters. The record count follows a credit one cycle late, because synthesis folds the late
  // credit into the add.
  always_ff @(posedge i_clk) begin
    credit_beats_r <= trk_head_r.beats;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r          <= 1'b0;
      cnt_records_r     <= '0;
      cnt_completions_r <= '0;
      cnt_bad_desc_r    <= '0;
      cnt_bresp_err_r   <= '0;
    end else begin
      credit_r <= credit;
      if (credit_r) begin
        cnt_records_r <= cnt_records_r + CNT_W'(credit_beats_r);
      end
      if (b_wb) begin
        cnt_completions_r <= cnt_completions_r + 1'b1;
      end
      if (i_alloc_valid && i_alloc_bad) begin
        cnt_bad_desc_r <= cnt_bad_desc_r + 1'b1;
      end
      if (b_fire && !b_ok) begin
        cnt_bresp_err_r <= cnt_bresp_err_r + 1'b1;
      end
    end
  end

  assign o_cnt_records = cnt_records_r;
  assign o_cnt_completions = cnt_completions_r;
  assign o_cnt_bad_desc = cnt_bad_desc_r;
  assign o_cnt_bresp_err = cnt_bresp_err_r;
  assign o_head = head_r;
  assign o_idle = (alloc_ptr_r == done_ptr_r) && !trk_valid_r;

`ifndef SYNTHESIS
  // The log never overflows, and every B answers a logged write
  a_trk_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) trk_fifo_push |-> trk_fifo_ready);
  a_trk_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) trk_fifo_valid |-> trk_valid_r);
  a_b_logged :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_axi_bvalid |-> trk_valid_r);

  // The bases of a data response are the buffer's byte count and weights in the table, and the
  // address read ahead is its buffer's
  a_credit_base :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      b_data |-> (credit_base == t_weight_r[b_slot]) && (acked_base == t_acked_r[b_slot]));
  a_trk_addr :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      trk_valid_r && !trk_head_r.wb |-> (trk_addr_r == t_addr_r[b_slot]));

  // Table order
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_alloc_valid |-> o_table_room);
  a_ptr_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      ((wb_ptr_r - done_ptr_r) <= (alloc_ptr_r - done_ptr_r))
      && ((alloc_ptr_r - done_ptr_r) <= PTR_W'(TABLE_DEPTH)));

  // Data responses land in buffers not yet written back
  a_b_slot_live :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) b_data |-> (t_out_r[b_slot] != '0));

  // A write-back answers the oldest buffer
  a_wb_done :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) b_wb |-> (wb_ptr_r != done_ptr_r));

  // The count pulses once it reaches IRQ_COUNT, so it never reaches 255 and never wraps
  a_irq_pending_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) irq_pending_r != '1);
`endif

endmodule
