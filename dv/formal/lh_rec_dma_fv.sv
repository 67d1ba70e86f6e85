// Proof checker of lh_rec_dma: loss accounting at the top and writes outstanding at the AXI ports
module lh_rec_dma_fv (
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic                [         lh_pkg::N_FEEDS-1:0] i_mrec_valid,
    input logic                                               running,
    input logic                [         lh_pkg::N_FEEDS-1:0] in_lost,
    input logic                [         lh_pkg::N_FEEDS-1:0] in_drop,
    input logic                [         lh_pkg::N_FEEDS-1:0] in_loss_made,
    input logic                                               q_push,
    input logic [lh_rec_dma_pkg::MAIN_COUNT_W-1:0]            q_count,
    input logic                                               q_valid,
    input logic                                               q_pop,
    input lh_rec_dma_pkg::qent_t                              q_data,
    input logic                                               discard,
    input logic                [                         1:0] discard_src,
    input logic                [           lh_pkg::CNT_W-1:0] discard_weight,
    input logic                                               cpl_lost_valid,
    input lh_rec_dma_pkg::weights_t                           cpl_lost,
    input lh_rec_dma_pkg::weights_t                           lost_in_r,
    input lh_rec_dma_pkg::weights_t                           lost_discard_r,
    input logic [lh_pkg::N_REC_SRC-1:0][lh_pkg::CNT_W-1:0]    cnt_lost_r,
    input logic [  lh_pkg::N_FEEDS-1:0][lh_pkg::CNT_W-1:0]    cnt_drop_r,
    input logic                [           lh_pkg::CNT_W-1:0] cnt_loss_records_r,
    input logic                                               b_data,
    input logic                                               b_wb,
    input logic                                               o_axi_awvalid,
    input logic                                               i_axi_awready,
    input logic                [                         7:0] o_axi_awlen,
    input logic                                               o_axi_wvalid,
    input logic                                               i_axi_wready,
    input logic                                               o_axi_wlast,
    input logic                                               i_axi_bvalid,
    input logic                                               o_axi_bready,
    input logic                                               issue_data,
    input logic                                               issue_wb,
    input logic                [                         5:0] data_out,
    input logic                [                         2:0] wb_out
);

  import lh_pkg::*;
  import lh_rec_dma_pkg::*;

  logic started_r = 1'b0;
  logic checking;

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  assign checking = started_r && i_rst_n;

  // Writes at the AXI ports: the kind of the command on AW, accepted writes by kind and the B handshakes
  logic aw_wb_r;
  logic aw_take;
  logic b_take;
  logic w_last_take;
  logic [6:0] data_open_r;
  logic [3:0] wb_open_r;
  logic [6:0] aw_open_r;
  logic [6:0] w_open_r;

  assign aw_take = o_axi_awvalid && i_axi_awready;
  assign b_take = i_axi_bvalid && o_axi_bready;
  assign w_last_take = o_axi_wvalid && i_axi_wready && o_axi_wlast;

  always_ff @(posedge i_clk) begin
    if (issue_data || issue_wb) begin
      aw_wb_r <= issue_wb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_open_r <= '0;
      wb_open_r   <= '0;
      aw_open_r   <= '0;
      w_open_r    <= '0;
    end else begin
      data_open_r <= data_open_r + 7'(aw_take && !aw_wb_r) - 7'(b_data);
      wb_open_r   <= wb_open_r + 4'(aw_take && aw_wb_r) - 4'(b_wb);
      aw_open_r   <= aw_open_r + 7'(aw_take) - 7'(b_take);
      w_open_r    <= w_open_r + 7'(w_last_take) - 7'(b_take);
    end
  end

  // Loss events by source as they happen, and the counters they must reach
  weights_t lost_sum_r;
  weights_t lost_now;
  logic [N_FEEDS-1:0][CNT_W-1:0] drop_sum_r;
  logic [CNT_W-1:0] loss_made_sum_r;

  always_comb begin
    for (int source = 0; source < N_REC_SRC; source++) begin
      lost_now[source] = cpl_lost_valid ? cpl_lost[source] : '0;
      if (source < N_FEEDS && in_lost[source]) begin
        lost_now[source] = lost_now[source] + 1'b1;
      end
      if (discard && int'(discard_src) == source) begin
        lost_now[source] = lost_now[source] + discard_weight;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_sum_r      <= '0;
      drop_sum_r      <= '0;
      loss_made_sum_r <= '0;
    end else begin
      for (int source = 0; source < N_REC_SRC; source++) begin
        lost_sum_r[source] <= lost_sum_r[source] + lost_now[source];
      end
      for (int feed = 0; feed < N_FEEDS; feed++) begin
        drop_sum_r[feed] <= drop_sum_r[feed] + CNT_W'(in_drop[feed]);
      end
      loss_made_sum_r <= loss_made_sum_r + CNT_W'(in_loss_made[0]) + CNT_W'(in_loss_made[1]);
    end
  end

`ifdef REC_DMA_CUT
  // Cut sub-units and the memory side. Each assumption on a cut unit is proved by that unit's own proof.
  logic [MAIN_COUNT_W-1:0] q_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_count_r <= '0;
    end else begin
      q_count_r <= q_count_r + MAIN_COUNT_W'(q_push) - MAIN_COUNT_W'(q_pop);
    end
  end

  always_comb begin
    if (started_r) begin
      assume (q_count == q_count_r);
    end
    if (checking) begin
      // Matcher queues (source queue proof): each offered record is lost, dropped or queued, lost exactly
      // while stopped
      assume (in_lost == (i_mrec_valid & {N_FEEDS{!running}}));
      assume ((in_drop & ~(i_mrec_valid & {N_FEEDS{running}})) == '0);

      // Intake (intake proof): the main FIFO never overflows
      assume (!q_push || int'(q_count_r) < MAIN_DEPTH);

      // Main FIFO (main FIFO proof): a head only when it holds a record
      assume (!q_valid || q_count_r != '0);

      // Completion unit (completion proof): each B handshake is decoded as one response of the kind of
      // its write
      assume (!(b_data && b_wb));
      assume ((b_data || b_wb) == b_take);
      assume (!b_data || data_open_r != '0);
      assume (!b_wb || wb_open_r != '0);

      // Memory: a response only for a write whose address and last beat it has taken
      assume (!b_take || (aw_open_r != '0 && w_open_r != '0));
    end
  end
`endif

  // Every loss event reaches its source's counter once, with its weight, two cycles later at most
  for (genvar source = 0; source < N_REC_SRC; source++) begin : g_lost
    always_comb begin
      if (checking) begin
        a_lost_count :
        assert (lost_sum_r[source] == cnt_lost_r[source] + lost_in_r[source] + lost_discard_r[source]);
      end
    end
  end

  // Drops and loss records counted once each
  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_drop
    always_comb begin
      if (checking) begin
        a_drop_count : assert (cnt_drop_r[feed] == drop_sum_r[feed]);
      end
    end
  end

  always_comb begin
    if (checking) begin
      a_loss_records : assert (cnt_loss_records_r == loss_made_sum_r);

      // A discarded record is counted with its source and weight
      a_discard_stopped : assert (!discard || !running);
      if (discard) begin
        a_discard_src : assert (discard_src == q_data.src);
        a_discard_weight :
        assert (discard_weight == (q_data.loss ? q_data.rec[LOSS_COUNT_LSB+:CNT_W] : CNT_W'(1)));
      end

      // Writes outstanding at the ports, by kind
      a_data_bound : assert (int'(data_open_r) <= MAX_DATA_BURSTS);
      a_wb_bound : assert (int'(wb_open_r) <= MAX_WB_BURSTS);
      a_data_out_max : assert (int'(data_out) <= MAX_DATA_BURSTS);
      a_wb_out_max : assert (int'(wb_out) <= MAX_WB_BURSTS);
      a_data_out : assert (7'(data_out) == data_open_r + 7'(o_axi_awvalid && !aw_wb_r));
      a_wb_out : assert (4'(wb_out) == wb_open_r + 4'(o_axi_awvalid && aw_wb_r));
      if (o_axi_awvalid && aw_wb_r) begin
        a_wb_single : assert (o_axi_awlen == '0);
      end
    end
  end

  // Reachability
  always_comb begin
    if (checking) begin
      c_loss_discard : cover (discard && q_data.loss && discard_weight > CNT_W'(1));
      c_lost_in : cover (in_lost[1] && discard && discard_src == 2'd1);
      c_cpl_lost : cover (cpl_lost_valid && cpl_lost[2] != '0 && discard);
      c_data_full : cover (int'(data_open_r) == MAX_DATA_BURSTS);
      c_wb_full : cover (int'(wb_open_r) == MAX_WB_BURSTS);
    end
  end

endmodule

bind lh_rec_dma lh_rec_dma_fv u_fv (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_mrec_valid      (i_mrec_valid),
    .running           (running),
    .in_lost           (in_lost),
    .in_drop           (in_drop),
    .in_loss_made      (in_loss_made),
    .q_push            (q_push),
    .q_count           (q_count),
    .q_valid           (q_valid),
    .q_pop             (q_pop),
    .q_data            (q_data),
    .discard           (discard),
    .discard_src       (discard_src),
    .discard_weight    (discard_weight),
    .cpl_lost_valid    (cpl_lost_valid),
    .cpl_lost          (cpl_lost),
    .lost_in_r         (lost_in_r),
    .lost_discard_r    (lost_discard_r),
    .cnt_lost_r        (cnt_lost_r),
    .cnt_drop_r        (cnt_drop_r),
    .cnt_loss_records_r(cnt_loss_records_r),
    .b_data            (b_data),
    .b_wb              (b_wb),
    .o_axi_awvalid     (o_axi_awvalid),
    .i_axi_awready     (i_axi_awready),
    .o_axi_awlen       (o_axi_awlen),
    .o_axi_wvalid      (o_axi_wvalid),
    .i_axi_wready      (i_axi_wready),
    .o_axi_wlast       (o_axi_wlast),
    .i_axi_bvalid      (i_axi_bvalid),
    .o_axi_bready      (o_axi_bready),
    .issue_data        (u_burst.issue_data),
    .issue_wb          (u_burst.issue_wb),
    .data_out          (data_out),
    .wb_out            (wb_out)
);

`ifdef REC_DMA_CUT
// Sub-units cut for the top proof. Their outputs are left undriven, so the prover drives them freely
// within the checker's assumptions.

module lh_rec_dma_intake
  import lh_pkg::*;
  import lh_rec_dma_pkg::*;
#(
    parameter int MATCH_QUEUE_DEPTH = MATCH_FIFO_DEPTH,
    parameter int MAIN_FIFO_DEPTH = MAIN_DEPTH
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  ts_t                           i_time,
    input  logic  [             3:0]      i_epoch,
    input  logic                          i_running,
    input  logic  [     N_FEEDS-1:0]      i_mrec_valid,
    input  rec_t  [     N_FEEDS-1:0]      i_mrec,
    output logic  [     N_FEEDS-1:0][4:0] o_mrec_level,
    input  logic  [     N_FEEDS-1:0]      i_hrec_valid,
    output logic  [     N_FEEDS-1:0]      o_hrec_ready,
    input  rec_t  [     N_FEEDS-1:0]      i_hrec,
    // Main FIFO
    input  logic  [MAIN_COUNT_W-1:0]      i_q_count,
    output logic                          o_q_push,
    output qent_t                         o_q_data,
    // Events
    output logic  [     N_FEEDS-1:0]      o_lost,
    output logic  [     N_FEEDS-1:0]      o_drop,
    output logic  [     N_FEEDS-1:0]      o_loss_made,
    output logic                          o_empty
);
endmodule

module lh_rec_dma_ramq #(
    parameter  int WIDTH   = 259,
    parameter  int DEPTH   = 64,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data
);
endmodule

module lh_rec_dma_fetch (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_running,
    input  logic                                 i_clear,
    input  logic [       lh_pkg::AXI_ADDR_W-1:0] i_ring_base,
    input  logic [lh_rec_dma_pkg::RING_HI_W-1:0] i_ring_hi_inc,
    input  logic [                         15:0] i_ring_mask,
    input  logic [                         15:0] i_tail,
    input  logic                                 i_tail_wr,
    // AR and R channels
    output logic                                 o_axi_arvalid,
    input  logic                                 i_axi_arready,
    output logic [       lh_pkg::AXI_ADDR_W-1:0] o_axi_araddr,
    input  logic                                 i_axi_rvalid,
    output logic                                 o_axi_rready,
    input  logic [       lh_pkg::AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [                          1:0] i_axi_rresp,
    input  logic                                 i_axi_rlast,
    // Cache head
    output logic                                 o_head_valid,
    output logic [       lh_pkg::AXI_ADDR_W-1:0] o_head_addr,
    output logic [                         31:0] o_head_length,
    output logic                                 o_head_irq,
    output logic                                 o_head_bad,
    input  logic                                 i_head_pop,
    // Errors and state
    output logic                                 o_rerr,
    output logic [       lh_pkg::AXI_ADDR_W-1:0] o_rerr_addr,
    output logic [                          1:0] o_rerr_resp,
    output logic                                 o_idle
);
endmodule

module lh_rec_dma_cpl
  import lh_pkg::*;
  import lh_rec_dma_pkg::*;
#(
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
endmodule

`endif
