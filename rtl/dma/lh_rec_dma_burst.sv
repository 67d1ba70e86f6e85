// Burst writer: keeps the open buffer, cuts queued records into INCR bursts of up to eight beats that
// never cross a 256-byte boundary, and drives AW and W for data bursts and descriptor write-backs.
// A burst is cut only from records already in the main FIFO, so its W beats follow back to back.
// Every write is logged in AW order for the completion unit, one cycle after its last W beat is loaded.
module lh_rec_dma_burst
  import lh_pkg::*;
  import lh_rec_dma_pkg::*;
#(
    parameter int DATA_BURSTS = MAX_DATA_BURSTS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_running,
    input  logic                   i_resetting,
    input  logic  [          15:0] i_flush_time,
    input  logic  [          31:0] i_buf_timeout,
    // Descriptor cache head
    input  logic                   i_head_valid,
    input  logic  [AXI_ADDR_W-1:0] i_head_addr,
    // Lengths are whole segments, so the byte bits below a beat are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [          31:0] i_head_length,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_head_irq,
    input  logic                   i_head_bad,
    output logic                   o_head_pop,
    // Buffer table
    input  logic                   i_table_room,
    input  logic  [    SLOT_W-1:0] i_alloc_slot,
    output logic                   o_alloc_valid,
    output logic                   o_alloc_bad,
    output logic                   o_alloc_irq,
    output logic  [AXI_ADDR_W-1:0] o_alloc_addr,
    output logic                   o_issue_valid,
    output logic  [    SLOT_W-1:0] o_issue_slot,
    output logic                   o_close_valid,
    output logic  [    SLOT_W-1:0] o_close_slot,
    output logic                   o_close_timeout,
    output logic                   o_close_reset,
    output logic                   o_close_error,
    input  logic                   i_wb_valid,
    input  logic  [AXI_ADDR_W-1:0] i_wb_addr,
    input  logic  [          31:0] i_wb_count,
    input  logic  [          31:0] i_wb_status,
    output logic                   o_wb_issue,
    input  logic                   i_b_data,
    input  logic                   i_b_wb,
    output logic                   o_trk_valid,
    output trk_t                   o_trk,
    // Main record FIFO
    input  logic                   i_q_push,
    input  logic                   i_q_valid,
    input  qent_t                  i_q_data,
    output logic                   o_q_pop,
    output logic                   o_discard,
    output logic  [           1:0] o_discard_src,
    output logic  [     CNT_W-1:0] o_discard_weight,
    // AW and W channels
    output logic                   o_axi_awvalid,
    input  logic                   i_axi_awready,
    output logic  [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic  [           7:0] o_axi_awlen,
    output logic                   o_axi_wvalid,
    input  logic                   i_axi_wready,
    output logic  [AXI_DATA_W-1:0] o_axi_wdata,
    output logic  [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                   o_axi_wlast,
    // Status
    output logic                   o_idle,
    output logic  [           5:0] o_data_out,
    output logic  [           2:0] o_wb_out,
    output logic                   o_burst
);

  localparam int LEFT_W = 32 - BEAT_SHIFT;
  localparam int WCMD_DEPTH = 8;
  localparam int WCMD_COUNT_W = $clog2(WCMD_DEPTH + 1);
  localparam logic [BEAT_W-1:0] FULL_BURST = BEAT_W'(BURST_BEATS);
  // 256-byte segment index within a 4 GB line, address bits 31:8
  localparam int SEG_INDEX_W = 24;

  // Open buffer
  logic open_valid_r;
  logic [SLOT_W-1:0] open_slot_r;
  logic [AXI_ADDR_W-1:0] open_addr_r;
  logic [AXI_ADDR_W-1:32] open_hi_plus_r;
  logic [LEFT_W-1:0] open_left_r;
  logic open_used_r;
  logic [31:0] open_timer_r;

  // Records not yet in a burst
  logic [MAIN_COUNT_W-1:0] unassigned_r;
  logic [15:0] flush_timer_r;

  // Address channel and writes in flight
  logic aw_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [7:0] aw_len_r;
  logic [5:0] data_out_r;
  logic [2:0] wb_out_r;

  // Write data channel
  logic w_valid_r;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic [AXI_STRB_W-1:0] w_strb_r;
  logic w_last_r;
  logic [BEAT_W-1:0] w_beat_r;
  logic [WCMD_COUNT_W-1:0] w_data_cmds_r;
  logic [N_FEEDS-1:0][CNT_W-1:0] acc_mweight_r;
  logic [N_FEEDS-1:0][BEAT_W-1:0] acc_hcount_r;
  logic acc_loss_r;

  // Beat loaded in the previous cycle, for the write log
  logic load_valid_r;
  logic load_wb_r;
  logic load_last_r;
  logic [SLOT_W-1:0] load_slot_r;
  logic [BEAT_W-1:0] load_beats_r;
  logic load_loss_r;
  logic [N_FEEDS-1:0][CNT_W-1:0] load_mweight_r;
  logic [N_FEEDS-1:0] load_hist_r;

  logic take;
  logic [BEAT_W-1:0] room;
  logic [BEAT_W-1:0] len;
  logic want;
  logic aw_free;
  logic wcmd_ready;
  logic wb_pick;
  logic issue_wb;
  logic issue_data;
  logic data_ready;
  logic full_close;
  logic timeout_close;
  logic stop_close;
  logic [BEAT_W-1:0] seg_next;
  logic [SEG_INDEX_W:0] seg_index_next;
  logic [AXI_ADDR_W-1:0] open_addr_step;
  logic [AXI_ADDR_W-1:0] open_addr_aw_ready;
  logic [AXI_ADDR_W-1:0] open_addr_aw_stall;
  logic discard_mode;

  wcmd_t wcmd_in;
  wcmd_t wcmd_head;
  logic wcmd_push;
  logic wcmd_valid;
  logic wcmd_pop;
  logic [WCMD_COUNT_W-1:0] wcmd_count;

  logic w_load_ok;
  logic w_load_wb;
  logic w_load_rec;
  logic w_rec_last;
  logic [N_FEEDS-1:0][CNT_W-1:0] sum_mweight;
  logic [N_FEEDS-1:0][BEAT_W-1:0] sum_hcount;
  logic sum_loss;

  // Taking the next descriptor
  assign take = !open_valid_r && i_running && i_head_valid && i_table_room;
  assign o_head_pop = take;
  assign o_alloc_valid = take;
  assign o_alloc_bad = i_head_bad;
  assign o_alloc_irq = i_head_irq;
  assign o_alloc_addr = i_head_addr;

  // Burst cut
  assign room = FULL_BURST - BEAT_W'(open_addr_r[7:BEAT_SHIFT]);
  assign len = (unassigned_r >= MAIN_COUNT_W'(room)) ? room : BEAT_W'(unassigned_r);
  assign want = open_valid_r && i_running && (unassigned_r != '0)
      && ((unassigned_r >= MAIN_COUNT_W'(room)) || (flush_timer_r >= i_flush_time));

  // Address channel arbitration, write-backs first
  assign aw_free = !aw_valid_r || i_axi_awready;
  assign wb_pick = i_wb_valid && (wb_out_r < 3'(MAX_WB_BURSTS));
  assign issue_wb = wb_pick && aw_free && wcmd_ready;
  assign data_ready = want && !wb_pick && wcmd_ready && (data_out_r < 6'(DATA_BURSTS));
  assign issue_data = data_ready && aw_free;
  assign o_wb_issue = issue_wb;
  assign o_issue_valid = issue_data;
  assign o_issue_slot = open_slot_r;
  assign o_burst = issue_data;

  // Buffer close
  assign full_close = issue_data && (open_left_r == LEFT_W'(len));
  assign timeout_close = open_valid_r && i_running && open_used_r && !issue_data
      && (open_timer_r >= i_buf_timeout);
  assign stop_close = open_valid_r && !i_running;
  assign o_close_valid = full_close || timeout_close || stop_close;
  assign o_close_slot = open_slot_r;
  assign o_close_timeout = timeout_close;
  assign o_close_reset = stop_close && i_resetting;
  assign o_close_error = stop_close && !i_resetting;

  assign seg_next = BEAT_W'(open_addr_r[7:BEAT_SHIFT]) + len;
  assign seg_index_next = {1'b0, open_addr_r[31:8]} + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
    end else if (take && !i_head_bad) begin
      open_valid_r <= 1'b1;
    end else if (o_close_valid) begin
      open_valid_r <= 1'b0;
    end
  end

  // The segment carry increments the address bits up to bit 31 only. A buffer is shorter than 4 GB,
  // so it crosses a 4 GB line at most once, and the upper half then takes the value formed when the
  // buffer was taken.
  always_comb begin
    open_addr_step = open_addr_r;
    if (seg_next == FULL_BURST) begin
      open_addr_step[31:8] = seg_index_next[SEG_INDEX_W-1:0];
      open_addr_step[7:0]  = '0;
      if (seg_index_next[SEG_INDEX_W]) begin
        open_addr_step[AXI_ADDR_W-1:32] = open_hi_plus_r;
      end
    end else begin
      open_addr_step[7:BEAT_SHIFT] = seg_next[2:0];
    end
  end

  // The AW ready port arrives late in the cycle, so both next addresses are formed from registers
  // and the port only selects between them at the flop. A take never meets an issue, because a
  // burst needs an open buffer.
  always_comb begin
    if (take) begin
      open_addr_aw_ready = i_head_addr;
      open_addr_aw_stall = i_head_addr;
    end else begin
      open_addr_aw_ready = data_ready ? open_addr_step : open_addr_r;
      open_addr_aw_stall = (data_ready && !aw_valid_r) ? open_addr_step : open_addr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    open_addr_r <= i_axi_awready ? open_addr_aw_ready : open_addr_aw_stall;
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      open_slot_r <= i_alloc_slot;
      open_hi_plus_r <= i_head_addr[AXI_ADDR_W-1:32] + 1'b1;
      open_left_r <= i_head_length[31:BEAT_SHIFT];
      open_used_r <= 1'b0;
      open_timer_r <= '0;
    end else if (issue_data) begin
      open_left_r  <= open_left_r - LEFT_W'(len);
      open_used_r  <= 1'b1;
      open_timer_r <= '0;
    end else if (open_timer_r != '1) begin
      open_timer_r <= open_timer_r + 1'b1;
    end
  end

  // Unassigned records and the flush timer
  assign discard_mode = !i_running && (w_data_cmds_r == '0);
  assign o_q_pop = w_load_rec || (discard_mode && i_q_valid);
  assign o_discard = discard_mode && i_q_valid;
  assign o_discard_src = i_q_data.src;
  assign o_discard_weight = rec_weight(i_q_data.loss, i_q_data.rec[LOSS_COUNT_LSB+:CNT_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unassigned_r  <= '0;
      flush_timer_r <= '0;
    end else begin
      unassigned_r <= unassigned_r + MAIN_COUNT_W'(i_q_push)
          - (issue_data ? MAIN_COUNT_W'(len) : '0) - MAIN_COUNT_W'(o_discard);
      if (issue_data || (unassigned_r == '0)) begin
        flush_timer_r <= '0;
      end else if (flush_timer_r != '1) begin
        flush_timer_r <= flush_timer_r + 1'b1;
      end
    end
  end

  // Address channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      data_out_r <= '0;
      wb_out_r   <= '0;
    end else begin
      if (issue_wb || issue_data) begin
        aw_valid_r <= 1'b1;
      end else if (i_axi_awready) begin
        aw_valid_r <= 1'b0;
      end
      data_out_r <= data_out_r + 6'(issue_data) - 6'(i_b_data);
      wb_out_r   <= wb_out_r + 3'(issue_wb) - 3'(i_b_wb);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_wb) begin
      aw_addr_r <= i_wb_addr;
      aw_len_r  <= '0;
    end else if (issue_data) begin
      aw_addr_r <= open_addr_r;
      aw_len_r  <= 8'(len) - 8'd1;
    end
  end

  assign o_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_axi_awaddr  = aw_addr_r;
  assign o_axi_awlen   = aw_len_r;

  // Write commands in AW order. The command is formed without the AW ready, which only decides the
  // push: when anything issues, the write-back is taken exactly when one is picked.
  always_comb begin
    wcmd_in.wb = wb_pick;
    wcmd_in.slot = open_slot_r;
    wcmd_in.beats = wb_pick ? BEAT_W'(1) : len;
    wcmd_in.wb_count = i_wb_count;
    wcmd_in.wb_status = i_wb_status;
  end
  assign wcmd_push = issue_wb || issue_data;

  lh_fifo #(
      .WIDTH    ($bits(wcmd_t)),
      .DEPTH    (WCMD_DEPTH),
      .LATE_PUSH(1'b1)
  ) u_wcmd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wcmd_push),
      .o_ready(wcmd_ready),
      .i_data (wcmd_in),
      .o_valid(wcmd_valid),
      .i_ready(wcmd_pop),
      .o_data (wcmd_head),
      .o_count(wcmd_count)
  );

  // Write data
  assign w_load_ok  = !w_valid_r || i_axi_wready;
  assign w_load_wb  = w_load_ok && wcmd_valid && wcmd_head.wb;
  assign w_load_rec = w_load_ok && wcmd_valid && !wcmd_head.wb && i_q_valid;
  assign w_rec_last = (w_beat_r == (wcmd_head.beats - 1'b1));
  assign wcmd_pop   = w_load_wb || (w_load_rec && w_rec_last);

  // Burst weights are summed one cycle behind the beats, because the adds do not fit behind the
  // main FIFO's read mux. The write log entry follows one cycle after the last beat is loaded, which
  // is still before its B response can arrive. Each beat's weight is steered to its source as it is
  // loaded, so the adds start straight from registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
    end else begin
      load_valid_r <= w_load_wb || w_load_rec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load_wb || w_load_rec) begin
      load_wb_r    <= wcmd_head.wb;
      load_last_r  <= w_load_wb || w_rec_last;
      load_slot_r  <= wcmd_head.slot;
      load_beats_r <= wcmd_head.beats;
      load_loss_r  <= i_q_data.loss;
      for (int feed = 0; feed < N_FEEDS; feed++) begin
        load_mweight_r[feed] <= (i_q_data.src == {1'b0, 1'(feed)}) ? rec_weight(
            i_q_data.loss, i_q_data.rec[LOSS_COUNT_LSB+:CNT_W]
        ) : '0;
        load_hist_r[feed] <= (i_q_data.src == {1'b1, 1'(feed)});
      end
    end
  end

  always_comb begin
    sum_loss = acc_loss_r || load_loss_r;
    for (int feed = 0; feed < N_FEEDS; feed++) begin
      sum_mweight[feed] = acc_mweight_r[feed] + load_mweight_r[feed];
      sum_hcount[feed]  = acc_hcount_r[feed] + BEAT_W'(load_hist_r[feed]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r     <= 1'b0;
      w_beat_r      <= '0;
      w_data_cmds_r <= '0;
      acc_mweight_r <= '0;
      acc_hcount_r  <= '0;
      acc_loss_r    <= 1'b0;
    end else begin
      if (load_valid_r && !load_wb_r) begin
        if (load_last_r) begin
          acc_mweight_r <= '0;
          acc_hcount_r  <= '0;
          acc_loss_r    <= 1'b0;
        end else begin
          acc_mweight_r <= sum_mweight;
          acc_hcount_r  <= sum_hcount;
          acc_loss_r    <= sum_loss;
        end
      end
      if (w_load_wb || w_load_rec) begin
        w_valid_r <= 1'b1;
      end else if (i_axi_wready) begin
        w_valid_r <= 1'b0;
      end
      if (w_load_rec) begin
        if (w_rec_last) begin
          w_beat_r <= '0;
        end else begin
          w_beat_r <= w_beat_r + 1'b1;
        end
      end
      w_data_cmds_r <= w_data_cmds_r + WCMD_COUNT_W'(issue_data)
          - WCMD_COUNT_W'(w_load_rec && w_rec_last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load_wb) begin
      w_data_r <= '0;
      w_data_r[160+:32] <= wcmd_head.wb_status;
      w_data_r[128+:32] <= wcmd_head.wb_count;
      w_strb_r <= WB_STRB;
    end else if (w_load_rec) begin
      w_data_r <= i_q_data.rec;
      w_strb_r <= '1;
    end
  end

  // WLAST is a control output, so it leaves reset known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_last_r <= 1'b0;
    end else if (w_load_wb) begin
      w_last_r <= 1'b1;
    end else if (w_load_rec) begin
      w_last_r <= w_rec_last;
    end
  end

  assign o_axi_wvalid = w_valid_r && i_rst_n;
  assign o_axi_wdata  = w_data_r;
  assign o_axi_wstrb  = w_strb_r;
  assign o_axi_wlast  = w_last_r;

  // Write log for the completion unit
  assign o_trk_valid  = load_valid_r && load_last_r;
  always_comb begin
    o_trk = '0;
    o_trk.wb = load_wb_r;
    o_trk.slot = load_slot_r;
    o_trk.beats = load_beats_r;
    if (!load_wb_r) begin
      o_trk.has_loss = sum_loss;
      o_trk.mweight  = sum_mweight;
      o_trk.hcount   = sum_hcount;
    end
  end

  assign o_idle = !aw_valid_r && (wcmd_count == '0) && !w_valid_r && !open_valid_r;
  assign o_data_out = data_out_r;
  assign o_wb_out = wb_out_r;

`ifndef SYNTHESIS
  // The queued command is of the kind that issued
  a_wcmd_kind :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) wcmd_push |-> (wcmd_in.wb == issue_wb));

  // A buffer is never taken while a burst is ready
  a_take_no_issue :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) take |-> !data_ready);

  // Outstanding limits
  a_data_limit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) data_out_r <= 6'(DATA_BURSTS));
  a_wb_limit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) wb_out_r <= 3'(MAX_WB_BURSTS));

  // The upper half moves on by exactly one at a 4 GB line
  a_hi_plus :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      issue_data && (seg_next == FULL_BURST) && seg_index_next[SEG_INDEX_W] |->
      (open_hi_plus_r == open_addr_r[AXI_ADDR_W-1:32] + 1'b1));

  // A burst never runs past its segment or its buffer
  a_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      issue_data |-> (len != '0) && (len <= room) && (LEFT_W'(len) <= open_left_r));
  a_open_left :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      open_valid_r |-> (open_left_r >= LEFT_W'(room)));

  // W never waits for data inside a data burst
  a_no_bubble :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      wcmd_valid && !wcmd_head.wb && (w_beat_r != '0) |-> i_q_valid);

  // AXI handshake stability
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid
      && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid
      && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wstrb
  ) && $stable(
      o_axi_wlast
  ));

  // No burst crosses 256 bytes
  a_no_cross :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_axi_awvalid |-> ((9'(o_axi_awaddr[7:0]) + ((9'(o_axi_awlen) + 9'd1) << BEAT_SHIFT)) <= 9'd256));
  a_aw_align :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_axi_awvalid |-> (o_axi_awaddr[BEAT_SHIFT-1:0] == '0) && (o_axi_awlen < 8'(BURST_BEATS)));
`endif

endmodule
