// Record writer: moves 32-byte records from the matchers and histogram units into buffers that software
// posts on a descriptor ring, over the 256-bit AXI4 master. Records queue in per-source FIFOs and a main
// FIFO, leave in bursts of up to eight beats, and each buffer is written back with its byte count and
// status in ring order once all its bursts are answered. Every record that cannot reach memory is counted.
module lh_rec_dma
  import lh_pkg::*;
  import lh_rec_dma_pkg::*;
#(
    // Sizes, smaller only in the layout of the whole unit. DATA_BURSTS, the data bursts in flight, also sets the
    // depth of the completion unit's write log.
    parameter int MATCH_QUEUE_DEPTH = MATCH_FIFO_DEPTH,
    parameter int MAIN_FIFO_DEPTH = MAIN_DEPTH,
    parameter int DATA_BURSTS = MAX_DATA_BURSTS
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  tod_bus_t                       i_tod,
    input  dma_cfg_t                       i_cfg,
    // Matcher inputs, lossy
    input  logic     [   N_FEEDS-1:0]      i_mrec_valid,
    input  rec_t     [   N_FEEDS-1:0]      i_mrec,
    output logic     [   N_FEEDS-1:0][4:0] o_mrec_level,
    // Histogram inputs
    input  logic     [   N_FEEDS-1:0]      i_hrec_valid,
    output logic     [   N_FEEDS-1:0]      o_hrec_ready,
    input  rec_t     [   N_FEEDS-1:0]      i_hrec,
    // AXI4 master
    output logic                           o_axi_awvalid,
    input  logic                           i_axi_awready,
    output logic     [  AXI_ID_W-1:0]      o_axi_awid,
    output logic     [AXI_ADDR_W-1:0]      o_axi_awaddr,
    output logic     [           7:0]      o_axi_awlen,
    output logic     [           2:0]      o_axi_awsize,
    output logic     [           1:0]      o_axi_awburst,
    output logic                           o_axi_awlock,
    output logic     [           3:0]      o_axi_awcache,
    output logic     [           2:0]      o_axi_awprot,
    output logic                           o_axi_wvalid,
    input  logic                           i_axi_wready,
    output logic     [AXI_DATA_W-1:0]      o_axi_wdata,
    output logic     [AXI_STRB_W-1:0]      o_axi_wstrb,
    output logic                           o_axi_wlast,
    input  logic                           i_axi_bvalid,
    output logic                           o_axi_bready,
    // Every transaction uses ID 0, so the response IDs carry nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [  AXI_ID_W-1:0]      i_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [           1:0]      i_axi_bresp,
    output logic                           o_axi_arvalid,
    input  logic                           i_axi_arready,
    output logic     [  AXI_ID_W-1:0]      o_axi_arid,
    output logic     [AXI_ADDR_W-1:0]      o_axi_araddr,
    output logic     [           7:0]      o_axi_arlen,
    output logic     [           2:0]      o_axi_arsize,
    output logic     [           1:0]      o_axi_arburst,
    output logic                           o_axi_arlock,
    output logic     [           3:0]      o_axi_arcache,
    output logic     [           2:0]      o_axi_arprot,
    input  logic                           i_axi_rvalid,
    output logic                           o_axi_rready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [  AXI_ID_W-1:0]      i_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [AXI_DATA_W-1:0]      i_axi_rdata,
    input  logic     [           1:0]      i_axi_rresp,
    input  logic                           i_axi_rlast,
    output dma_sts_t                       o_sts
);

  // Error code kinds, in bits 7:4 of the error code
  localparam logic [3:0] ERR_KIND_DATA = 4'd1;
  localparam logic [3:0] ERR_KIND_WB = 4'd2;
  localparam logic [3:0] ERR_KIND_DESC = 4'd3;
  localparam logic [2:0] AXSIZE_32B = 3'd5;
  localparam logic [1:0] AXBURST_INCR = 2'b01;
  localparam logic [3:0] AXCACHE_NORMAL = 4'b0011;

  // Only the time and epoch of the bus are used
  /* verilator lint_off UNUSEDSIGNAL */
  tod_bus_t tod_r;
  /* verilator lint_on UNUSEDSIGNAL */
  ts_t tod_time;
  dma_state_e state_r;
  logic running;
  logic resetting;
  logic ring_reset_go;
  logic error_go;
  logic drained;
  logic clear;
  logic ring_unused_r;
  logic ring_size_load;
  logic [15:0] ring_mask_r;
  logic [AXI_ADDR_W-1:0] ring_base_r;
  logic [RING_HI_W-1:0] ring_hi_inc_r;

  // Intake and main FIFO
  logic q_push;
  qent_t q_push_data;
  logic [$clog2(MAIN_FIFO_DEPTH + 1)-1:0] q_fill;
  logic [MAIN_COUNT_W-1:0] q_count;
  logic q_valid;
  logic q_pop;
  qent_t q_data;
  logic [N_FEEDS-1:0] in_lost;
  logic [N_FEEDS-1:0] in_drop;
  logic [N_FEEDS-1:0] in_loss_made;
  logic intake_empty;

  // Descriptor cache
  logic head_valid;
  logic [AXI_ADDR_W-1:0] head_addr;
  logic [31:0] head_length;
  logic head_irq;
  logic head_bad;
  logic head_pop;
  logic rerr;
  logic [AXI_ADDR_W-1:0] rerr_addr;
  logic [1:0] rerr_resp;
  logic fetch_idle;

  // Burst writer and completion
  logic table_room;
  logic [SLOT_W-1:0] alloc_slot;
  logic alloc_valid;
  logic alloc_bad;
  logic alloc_irq;
  logic [AXI_ADDR_W-1:0] alloc_addr;
  logic issue_valid;
  logic [SLOT_W-1:0] issue_slot;
  logic close_valid;
  logic [SLOT_W-1:0] close_slot;
  logic close_timeout;
  logic close_reset;
  logic close_error;
  logic wb_valid;
  logic [AXI_ADDR_W-1:0] wb_addr;
  logic [31:0] wb_count;
  logic [31:0] wb_status;
  logic wb_issue;
  logic b_data;
  logic b_wb;
  logic trk_valid;
  trk_t trk;
  logic discard;
  logic [1:0] discard_src;
  logic [CNT_W-1:0] discard_weight;
  logic burst_idle;
  logic [5:0] data_out;
  logic [2:0] wb_out;
  logic burst_issued;
  logic cpl_lost_valid;
  weights_t cpl_lost;
  logic berr;
  logic [AXI_ADDR_W-1:0] berr_addr;
  logic [1:0] berr_resp;
  logic berr_wb;
  logic [15:0] head;
  logic evt_done;
  logic [CNT_W-1:0] cnt_records;
  logic [CNT_W-1:0] cnt_completions;
  logic [CNT_W-1:0] cnt_bad_desc;
  logic [CNT_W-1:0] cnt_bresp_err;
  logic cpl_idle;

  // Counters kept here
  logic [N_FEEDS-1:0][CNT_W-1:0] cnt_drop_r;
  logic [N_FEEDS-1:0][CNT_W-1:0] cnt_drop_next;
  logic [CNT_W-1:0] cnt_loss_records_one;
  logic [CNT_W-1:0] cnt_loss_records_two;
  logic [CNT_W-1:0] cnt_bursts_next;
  logic burst_issued_r;
  logic [CNT_W-1:0] cnt_rresp_err_next;
  logic [N_REC_SRC-1:0][CNT_W-1:0] cnt_lost_r;
  weights_t lost_in_r;
  weights_t lost_discard_r;
  logic [CNT_W-1:0] cnt_loss_records_r;
  logic [CNT_W-1:0] cnt_bursts_r;
  logic [CNT_W-1:0] cnt_rresp_err_r;
  logic [7:0] err_code_r;
  logic [AXI_ADDR_W-1:0] err_addr_r;
  logic err_seen_r;
  logic ring_reset_q;
  logic evt_err_r;
  logic evt_drop_r;

  // Local time copy, cleared by reset like the bus, so that it never shows the time from before a
  // one-cycle reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_r <= '0;
    end else begin
      tod_r <= i_tod;
    end
  end

  assign tod_time = tod_r.now;

  // Descriptors sit on 32-byte lines whatever the low bits of the base say. The base and the increment
  // of its upper part follow a change two cycles late. That is safe because the base only changes
  // while the ring is stopped, and the register block spaces the ENABLE write further apart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_base_r   <= '0;
      ring_hi_inc_r <= '0;
    end else begin
      ring_base_r   <= {i_cfg.ring_base[AXI_ADDR_W-1:DESC_SHIFT], DESC_SHIFT'(0)};
      ring_hi_inc_r <= ring_base_r[AXI_ADDR_W-1:RING_LOW_W] + 1'b1;
    end
  end

  // Ring size in use, 1 to 16 index bits. It follows RING_LOG2 one cycle late only while the ring is
  // unused, from a hard reset or the end of a ring reset up to the first tail write, because the fetch
  // index, the tail copy and the head are all masked with it. A tail write in the same cycle wins.
  // Reset loads the size rather than a constant, so that a size held through reset never changes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      ring_unused_r <= 1'b1;
    end else if (i_cfg.tail_wr) begin
      ring_unused_r <= 1'b0;
    end
  end

  assign ring_size_load = !i_rst_n || clear || (ring_unused_r && !i_cfg.tail_wr);

  always_ff @(posedge i_clk) begin
    if (!ring_size_load) begin
      ring_mask_r <= ring_mask_r;
    end else if (i_cfg.ring_log2 == '0) begin
      ring_mask_r <= 16'h0001;
    end else if (i_cfg.ring_log2 >= 5'd16) begin
      ring_mask_r <= 16'hFFFF;
    end else begin
      ring_mask_r <= 16'((17'h1 << i_cfg.ring_log2) - 17'h1);
    end
  end

  // Ring state
  assign running = (state_r == DMA_RUNNING);
  assign resetting = (state_r == DMA_RESETTING);
  assign ring_reset_go = i_cfg.ring_reset && !resetting;
  assign error_go = berr || rerr;
  assign drained = intake_empty && (q_count == '0) && burst_idle && fetch_idle && cpl_idle
      && (data_out == '0) && (wb_out == '0);
  assign clear = resetting && drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DMA_STOPPED;
    end else begin
      unique case (state_r)
        DMA_STOPPED: begin
          if (ring_reset_go) begin
            state_r <= DMA_RESETTING;
          end else if (i_cfg.enable) begin
            state_r <= DMA_RUNNING;
          end
        end
        DMA_RUNNING: begin
          if (ring_reset_go) begin
            state_r <= DMA_RESETTING;
          end else if (error_go) begin
            state_r <= DMA_ERROR;
          end
        end
        DMA_ERROR: begin
          if (ring_reset_go) begin
            state_r <= DMA_RESETTING;
          end
        end
        DMA_RESETTING: begin
          if (drained) begin
            state_r <= DMA_STOPPED;
          end
        end
        default: state_r <= DMA_STOPPED;
      endcase
    end
  end

  lh_rec_dma_intake #(
      .MATCH_QUEUE_DEPTH(MATCH_QUEUE_DEPTH),
      .MAIN_FIFO_DEPTH  (MAIN_FIFO_DEPTH)
  ) u_intake (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_time      (tod_time),
      .i_epoch     (tod_r.epoch),
      .i_running   (running),
      .i_mrec_valid(i_mrec_valid),
      .i_mrec      (i_mrec),
      .o_mrec_level(o_mrec_level),
      .i_hrec_valid(i_hrec_valid),
      .o_hrec_ready(o_hrec_ready),
      .i_hrec      (i_hrec),
      .i_q_count   (q_count),
      .o_q_push    (q_push),
      .o_q_data    (q_push_data),
      .o_lost      (in_lost),
      .o_drop      (in_drop),
      .o_loss_made (in_loss_made),
      .o_empty     (intake_empty)
  );

  lh_rec_dma_ramq #(
      .WIDTH(QENT_W),
      .DEPTH(MAIN_FIFO_DEPTH)
  ) u_main_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (q_push),
      .i_data (q_push_data),
      .o_count(q_fill),
      .o_valid(q_valid),
      .i_ready(q_pop),
      .o_data (q_data)
  );

  assign q_count = MAIN_COUNT_W'(q_fill);

  lh_rec_dma_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_running    (running),
      .i_clear      (clear),
      .i_ring_base  (ring_base_r),
      .i_ring_hi_inc(ring_hi_inc_r),
      .i_ring_mask  (ring_mask_r),
      .i_tail       (i_cfg.tail),
      .i_tail_wr    (i_cfg.tail_wr),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_araddr (o_axi_araddr),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .o_head_valid (head_valid),
      .o_head_addr  (head_addr),
      .o_head_length(head_length),
      .o_head_irq   (head_irq),
      .o_head_bad   (head_bad),
      .i_head_pop   (head_pop),
      .o_rerr       (rerr),
      .o_rerr_addr  (rerr_addr),
      .o_rerr_resp  (rerr_resp),
      .o_idle       (fetch_idle)
  );

  lh_rec_dma_burst #(
      .DATA_BURSTS(DATA_BURSTS)
  ) u_burst (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_running       (running),
      .i_resetting     (resetting),
      .i_flush_time    (i_cfg.flush_time),
      .i_buf_timeout   (i_cfg.buf_timeout),
      .i_head_valid    (head_valid),
      .i_head_addr     (head_addr),
      .i_head_length   (head_length),
      .i_head_irq      (head_irq),
      .i_head_bad      (head_bad),
      .o_head_pop      (head_pop),
      .i_table_room    (table_room),
      .i_alloc_slot    (alloc_slot),
      .o_alloc_valid   (alloc_valid),
      .o_alloc_bad     (alloc_bad),
      .o_alloc_irq     (alloc_irq),
      .o_alloc_addr    (alloc_addr),
      .o_issue_valid   (issue_valid),
      .o_issue_slot    (issue_slot),
      .o_close_valid   (close_valid),
      .o_close_slot    (close_slot),
      .o_close_timeout (close_timeout),
      .o_close_reset   (close_reset),
      .o_close_error   (close_error),
      .i_wb_valid      (wb_valid),
      .i_wb_addr       (wb_addr),
      .i_wb_count      (wb_count),
      .i_wb_status     (wb_status),
      .o_wb_issue      (wb_issue),
      .i_b_data        (b_data),
      .i_b_wb          (b_wb),
      .o_trk_valid     (trk_valid),
      .o_trk           (trk),
      .i_q_push        (q_push),
      .i_q_valid       (q_valid),
      .i_q_data        (q_data),
      .o_q_pop         (q_pop),
      .o_discard       (discard),
      .o_discard_src   (discard_src),
      .o_discard_weight(discard_weight),
      .o_axi_awvalid   (o_axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (o_axi_awlen),
      .o_axi_wvalid    (o_axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wstrb     (o_axi_wstrb),
      .o_axi_wlast     (o_axi_wlast),
      .o_idle          (burst_idle),
      .o_data_out      (data_out),
      .o_wb_out        (wb_out),
      .o_burst         (burst_issued)
  );

  lh_rec_dma_cpl #(
      .LOG_DEPTH(DATA_BURSTS + MAX_WB_BURSTS)
  ) u_cpl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (clear),
      .i_ring_base      (ring_base_r),
      .i_ring_hi_inc    (ring_hi_inc_r),
      .i_ring_mask      (ring_mask_r),
      .i_irq_count      (i_cfg.irq_count),
      .i_irq_time       (i_cfg.irq_time),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_bad      (alloc_bad),
      .i_alloc_irq      (alloc_irq),
      .i_alloc_addr     (alloc_addr),
      .o_alloc_slot     (alloc_slot),
      .o_table_room     (table_room),
      .i_issue_valid    (issue_valid),
      .i_issue_slot     (issue_slot),
      .i_close_valid    (close_valid),
      .i_close_slot     (close_slot),
      .i_close_timeout  (close_timeout),
      .i_close_reset    (close_reset),
      .i_close_error    (close_error),
      .o_wb_valid       (wb_valid),
      .o_wb_addr        (wb_addr),
      .o_wb_count       (wb_count),
      .o_wb_status      (wb_status),
      .i_wb_issue       (wb_issue),
      .i_trk_valid      (trk_valid),
      .i_trk            (trk),
      .i_axi_bvalid     (i_axi_bvalid),
      .o_axi_bready     (o_axi_bready),
      .i_axi_bresp      (i_axi_bresp),
      .o_b_data         (b_data),
      .o_b_wb           (b_wb),
      .o_lost_valid     (cpl_lost_valid),
      .o_lost           (cpl_lost),
      .o_berr           (berr),
      .o_berr_addr      (berr_addr),
      .o_berr_resp      (berr_resp),
      .o_berr_wb        (berr_wb),
      .o_head           (head),
      .o_evt_done       (evt_done),
      .o_cnt_records    (cnt_records),
      .o_cnt_completions(cnt_completions),
      .o_cnt_bad_desc   (cnt_bad_desc),
      .o_cnt_bresp_err  (cnt_bresp_err),
      .o_idle           (cpl_idle)
  );

  // Fixed AXI attributes, one ID
  assign o_axi_awid = '0;
  assign o_axi_awsize = AXSIZE_32B;
  assign o_axi_awburst = AXBURST_INCR;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = AXCACHE_NORMAL;
  assign o_axi_awprot = '0;
  assign o_axi_arid = '0;
  assign o_axi_arlen = '0;
  assign o_axi_arsize = AXSIZE_32B;
  assign o_axi_arburst = AXBURST_INCR;
  assign o_axi_arlock = 1'b0;
  assign o_axi_arcache = AXCACHE_NORMAL;
  assign o_axi_arprot = '0;

  // Lost records by source, staged so each counter takes one three-input add
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_in_r      <= '0;
      lost_discard_r <= '0;
    end else begin
      lost_in_r      <= '0;
      lost_discard_r <= '0;
      for (int feed = 0; feed < N_FEEDS; feed++) begin
        lost_in_r[feed] <= CNT_W'(in_lost[feed]);
      end
      if (discard) begin
        lost_discard_r[discard_src] <= discard_weight;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_lost_r <= '0;
    end else begin
      for (int source = 0; source < N_REC_SRC; source++) begin
        cnt_lost_r[source] <= cnt_lost_r[source] + lost_in_r[source] + lost_discard_r[source]
            + (cpl_lost_valid ? cpl_lost[source] : '0);
      end
    end
  end

  // Other counters. Their events arrive late in the cycle, so each event only selects an increment
  // that was formed from the counter alone. The burst count takes its event from a register, since
  // synthesis folded the select back into the increment there.
  always_comb begin
    for (int feed = 0; feed < N_FEEDS; feed++) begin
      cnt_drop_next[feed] = cnt_drop_r[feed] + 1'b1;
    end
    cnt_loss_records_one = cnt_loss_records_r + 1'b1;
    cnt_loss_records_two = cnt_loss_records_r + CNT_W'(2);
    cnt_bursts_next = cnt_bursts_r + 1'b1;
    cnt_rresp_err_next = cnt_rresp_err_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_drop_r         <= '0;
      cnt_loss_records_r <= '0;
      cnt_bursts_r       <= '0;
      burst_issued_r     <= 1'b0;
      cnt_rresp_err_r    <= '0;
      evt_err_r          <= 1'b0;
      evt_drop_r         <= 1'b0;
    end else begin
      for (int feed = 0; feed < N_FEEDS; feed++) begin
        if (in_drop[feed]) begin
          cnt_drop_r[feed] <= cnt_drop_next[feed];
        end
      end
      if (&in_loss_made) begin
        cnt_loss_records_r <= cnt_loss_records_two;
      end else if (|in_loss_made) begin
        cnt_loss_records_r <= cnt_loss_records_one;
      end
      if (burst_issued_r) begin
        cnt_bursts_r <= cnt_bursts_next;
      end
      if (rerr) begin
        cnt_rresp_err_r <= cnt_rresp_err_next;
      end
      burst_issued_r <= burst_issued;
      evt_err_r <= error_go;
      evt_drop_r <= |in_drop;
    end
  end

  // First error since the last ring reset
  // Error responses reach us a cycle late, so one answered in the cycle of the ring reset pulse shows up in the
  // cycle after it. We skip it there, because the pulse wins over an error of its own cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_reset_q <= 1'b0;
    end else begin
      ring_reset_q <= ring_reset_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_seen_r <= 1'b0;
      err_code_r <= '0;
      err_addr_r <= '0;
    end else if (ring_reset_go) begin
      err_seen_r <= 1'b0;
      err_code_r <= '0;
      err_addr_r <= '0;
    end else if (error_go && !err_seen_r && !ring_reset_q) begin
      err_seen_r <= 1'b1;
      if (berr) begin
        err_code_r <= {(berr_wb ? ERR_KIND_WB : ERR_KIND_DATA), 2'b00, berr_resp};
        err_addr_r <= berr_addr;
      end else begin
        err_code_r <= {ERR_KIND_DESC, 2'b00, rerr_resp};
        err_addr_r <= rerr_addr;
      end
    end
  end

  // Status
  always_comb begin
    o_sts = '0;
    o_sts.state = state_r;
    o_sts.err_code = err_code_r;
    o_sts.err_addr = err_addr_r;
    o_sts.head = head;
    o_sts.cnt_records = cnt_records;
    o_sts.cnt_loss_records = cnt_loss_records_r;
    o_sts.cnt_drop = cnt_drop_r;
    o_sts.cnt_lost = cnt_lost_r;
    o_sts.cnt_bursts = cnt_bursts_r;
    o_sts.cnt_bad_desc = cnt_bad_desc;
    o_sts.cnt_completions = cnt_completions;
    o_sts.cnt_bresp_err = cnt_bresp_err;
    o_sts.cnt_rresp_err = cnt_rresp_err_r;
    o_sts.evt_done = evt_done;
    o_sts.evt_err = evt_err_r;
    o_sts.evt_drop = evt_drop_r;
  end

`ifndef SYNTHESIS
  // The counts between the sub-units keep their full widths, so the sizes may only shrink
  initial begin
    assert ((MATCH_QUEUE_DEPTH <= MATCH_FIFO_DEPTH) && (MAIN_FIFO_DEPTH <= MAIN_DEPTH)
        && (DATA_BURSTS <= MAX_DATA_BURSTS))
    else $error("lh_rec_dma sizes above the full ones");
  end

  // Writes in flight, counted at the handshakes
  int aw_open;
  int w_beats;
  int aw_lens [$];
  int w_lens  [$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open <= 0;
      w_beats <= 0;
      aw_lens.delete();
      w_lens.delete();
    end else begin
      aw_open <= aw_open + int'(o_axi_awvalid && i_axi_awready) - int'(i_axi_bvalid && o_axi_bready);
      if (o_axi_awvalid && i_axi_awready) begin
        aw_lens.push_back(int'(o_axi_awlen) + 1);
      end
      if (o_axi_wvalid && i_axi_wready) begin
        if (o_axi_wlast) begin
          w_lens.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if ((aw_lens.size() > 0) && (w_lens.size() > 0)) begin
        a_wlast_len :
        assert (aw_lens[0] == w_lens[0])
        else $error("WLAST after %0d beats, AWLEN asked %0d", w_lens[0], aw_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      aw_open <= DATA_BURSTS + MAX_WB_BURSTS);
  a_w_burst_len :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_axi_wvalid |-> (w_beats < BURST_BEATS) && ((w_beats == BURST_BEATS - 1) -> o_axi_wlast));

  // Read channel
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ));
  a_ar_align :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_axi_arvalid |-> (o_axi_araddr[4:0] == '0));

  // Histogram inputs are never taken outside the running state
  a_hist_stopped :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (|o_hrec_ready) |-> running);

  // A ring reset ends with nothing left inside
  a_clear_empty :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      clear |-> (q_count == '0) && intake_empty);

  // Ring size changes only at the ring's reset point
  a_ring_size_at_reset :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      $changed(ring_mask_r) |-> (u_fetch.fetch_idx_r == '0) && (u_fetch.resp_idx_r == '0)
      && (u_fetch.tail_r == '0) && (head == '0) && (u_cpl.wb_idx_r == '0) && fetch_idle && !head_valid
      && burst_idle && cpl_idle && (data_out == '0) && (wb_out == '0));
  a_ring_size_frozen :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && i_cfg.tail_wr && !clear |=> $stable(ring_mask_r));
`endif

endmodule
