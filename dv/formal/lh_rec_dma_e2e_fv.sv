// Bounded checkers of lh_rec_dma across its sub-units: records from the inputs to W, and the ring indices

// Parts shared by both checkers
module lh_rec_dma_e2e_env (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [ 4:0] ring_log2,
    input logic [15:0] tail,
    input logic        tail_wr,
    input logic [15:0] head,
    input logic [15:0] tail_copy,
    input logic [15:0] ring_mask_r,
    input logic        o_axi_awvalid,
    input logic        i_axi_awready,
    input logic        o_axi_wvalid,
    input logic        i_axi_wready,
    input logic        o_axi_wlast,
    input logic        i_axi_bvalid,
    input logic        o_axi_bready,
    input logic        o_axi_arvalid,
    input logic        i_axi_arready,
    input logic        i_axi_rvalid,
    input logic        i_axi_rlast,
    output logic       checking,
    output logic [7:0] aw_open_r,
    output logic [7:0] w_open_r
);

  logic started_r = 1'b0;
  logic [7:0] ar_open_r;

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

  // Fixed ring size from the first cycle
  always_comb begin
    assume (ring_log2 == 5'(`RING_LOG2_FV));
  end

  // Software posts a tail only forward and never past the head
  always_comb begin
    if (checking && tail_wr) begin
      assume (((tail - head) & ring_mask_r) >= ((tail_copy - head) & ring_mask_r));
    end
  end

  // Memory side: a B only for a write whose address and last beat were taken, an R only for an
  // accepted read, and every read a single beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_open_r  <= '0;
      ar_open_r <= '0;
    end else begin
      aw_open_r <= aw_open_r + 8'(o_axi_awvalid && i_axi_awready) - 8'(i_axi_bvalid && o_axi_bready);
      w_open_r  <= w_open_r + 8'(o_axi_wvalid && i_axi_wready && o_axi_wlast)
          - 8'(i_axi_bvalid && o_axi_bready);
      ar_open_r <= ar_open_r + 8'(o_axi_arvalid && i_axi_arready) - 8'(i_axi_rvalid);
    end
  end

  always_comb begin
    if (checking) begin
      assume (!i_axi_bvalid || (aw_open_r != '0 && w_open_r != '0));
      assume (!i_axi_rvalid || ar_open_r != '0);
      assume (!i_axi_rvalid || i_axi_rlast);
    end
  end

endmodule

`ifdef E2E_RECORDS

// Records from the matcher and histogram inputs to W, with the descriptor fetch and completion unit cut
module lh_rec_dma_e2e_fv (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input lh_pkg::dma_cfg_t                             i_cfg,
    input logic             [      lh_pkg::N_FEEDS-1:0] i_mrec_valid,
    input lh_pkg::rec_t     [      lh_pkg::N_FEEDS-1:0] i_mrec,
    input logic             [      lh_pkg::N_FEEDS-1:0] i_hrec_valid,
    input logic             [      lh_pkg::N_FEEDS-1:0] o_hrec_ready,
    input lh_pkg::rec_t     [      lh_pkg::N_FEEDS-1:0] i_hrec,
    input logic             [      lh_pkg::N_FEEDS-1:0] accept,
    input logic             [      lh_pkg::N_FEEDS-1:0] freeze,
    input logic                                         q_pop,
    input lh_rec_dma_pkg::qent_t                        q_data,
    input logic                                         discard,
    input logic                                         issue_data,
    input logic                                         issue_wb,
    input logic                                         b_data,
    input logic                                         b_wb,
    input logic                                         o_axi_awvalid,
    input logic                                         i_axi_awready,
    input logic                                         o_axi_wvalid,
    input logic                                         i_axi_wready,
    input logic             [   lh_pkg::AXI_DATA_W-1:0] o_axi_wdata,
    input logic                                         o_axi_wlast,
    input logic                                         i_axi_bvalid,
    input logic                                         o_axi_bready,
    input logic                                         o_axi_arvalid,
    input logic                                         i_axi_arready,
    input logic                                         i_axi_rvalid,
    input logic                                         i_axi_rlast,
    input logic             [                     15:0] ring_mask_r
);

  import lh_pkg::*;
  import lh_rec_dma_pkg::*;

  localparam int INSIDE_W = 8;

  logic checking;
  logic [7:0] aw_open_r;
  logic [7:0] w_open_r;

  lh_rec_dma_e2e_env u_env (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .ring_log2    (i_cfg.ring_log2),
      .tail         (i_cfg.tail),
      .tail_wr      (1'b0),
      .head         ('0),
      .tail_copy    ('0),
      .ring_mask_r  (ring_mask_r),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rvalid (i_axi_rvalid),
      .i_axi_rlast  (i_axi_rlast),
      .checking     (checking),
      .aw_open_r    (aw_open_r),
      .w_open_r     (w_open_r)
  );

  // Completion unit: each B handshake is decoded as one response of the kind of an outstanding write,
  // which its own proof shows
  logic aw_wb_r;
  logic [6:0] data_open_r;
  logic [3:0] wb_open_r;

  always_ff @(posedge i_clk) begin
    if (issue_data || issue_wb) begin
      aw_wb_r <= issue_wb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_open_r <= '0;
      wb_open_r   <= '0;
    end else begin
      data_open_r <= data_open_r + 7'(o_axi_awvalid && i_axi_awready && !aw_wb_r) - 7'(b_data);
      wb_open_r   <= wb_open_r + 4'(o_axi_awvalid && i_axi_awready && aw_wb_r) - 4'(b_wb);
    end
  end

  always_comb begin
    if (checking) begin
      assume (!(b_data && b_wb));
      assume ((b_data || b_wb) == (i_axi_bvalid && o_axi_bready));
      assume (!b_data || data_open_r != '0);
      assume (!b_wb || wb_open_r != '0);
    end
  end

  // Items of each source between their entry (a queued record or loss record, or a taken histogram
  // record) and their pop from the main FIFO
  logic [N_REC_SRC-1:0] enter;
  logic [N_REC_SRC-1:0] leave;
  logic [N_REC_SRC-1:0][INSIDE_W-1:0] inside_r;

  always_comb begin
    for (int source = 0; source < N_REC_SRC; source++) begin
      leave[source] = q_pop && int'(q_data.src) == source;
    end
    for (int feed = 0; feed < N_FEEDS; feed++) begin
      enter[feed] = accept[feed] || freeze[feed];
      enter[N_FEEDS+feed] = i_hrec_valid[feed] && o_hrec_ready[feed];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < N_REC_SRC; source++) begin
      if (!i_rst_n) begin
        inside_r[source] <= '0;
      end else begin
        inside_r[source] <= inside_r[source] + INSIDE_W'(enter[source])
            + INSIDE_W'(source < N_FEEDS && accept[source] && freeze[source]) - INSIDE_W'(leave[source]);
      end
    end
  end

  // Followed record, picked freely as it enters. A loss record frozen in the cycle of a record's
  // entry goes ahead of it.
  logic pick;
  logic [1:0] pick_src;
  rec_t pick_rec;
  logic picked;
  logic [INSIDE_W-1:0] pick_ahead;

  logic track_r;
  logic done_r;
  logic wait_w_r;
  logic [1:0] track_src_r;
  rec_t track_rec_r;
  logic [INSIDE_W-1:0] ahead_r;
  logic track_leave;

  always_comb begin
    pick_ahead = inside_r[pick_src] - INSIDE_W'(leave[pick_src]);
    if (pick_src < 2'(N_FEEDS)) begin
      picked = pick && accept[pick_src];
      pick_rec = i_mrec[pick_src];
      pick_ahead = pick_ahead + INSIDE_W'(freeze[pick_src]);
    end else begin
      picked = pick && enter[pick_src];
      pick_rec = i_hrec[pick_src-2'(N_FEEDS)];
    end
  end

  assign track_leave = track_r && leave[track_src_r] && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r  <= 1'b0;
      done_r   <= 1'b0;
      wait_w_r <= 1'b0;
    end else if (!track_r && !wait_w_r && !done_r && picked) begin
      track_r     <= 1'b1;
      track_src_r <= pick_src;
      track_rec_r <= pick_rec;
      ahead_r     <= pick_ahead;
    end else if (track_r && leave[track_src_r]) begin
      if (ahead_r == '0) begin
        track_r  <= 1'b0;
        wait_w_r <= !discard;
        done_r   <= discard;
      end else begin
        ahead_r <= ahead_r - 1'b1;
      end
    end else if (wait_w_r && o_axi_wvalid && i_axi_wready) begin
      wait_w_r <= 1'b0;
      done_r   <= 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      // The followed record leaves the main FIFO after exactly the items of its source that entered
      // before it, as itself, and then waits on W until the beat is taken, unless it was discarded
      if (track_r) begin
        a_track_inside : assert (ahead_r < inside_r[track_src_r]);
      end
      if (track_leave) begin
        a_track_pop : assert (!q_data.loss && q_data.rec == track_rec_r);
      end
      if (wait_w_r) begin
        a_track_w : assert (o_axi_wvalid && o_axi_wdata == AXI_DATA_W'(track_rec_r));
      end
    end
  end

  // Reachability
  always_comb begin
    if (checking) begin
      c_match_w : cover (wait_w_r && o_axi_wvalid && i_axi_wready && track_src_r == 2'd1);
      c_hist_w : cover (wait_w_r && o_axi_wvalid && i_axi_wready && track_src_r == 2'd2);
      c_behind : cover (track_leave && !discard && track_src_r == 2'd0 && inside_r[0] > 1);
      c_discard : cover (track_leave && discard);
    end
  end

endmodule

bind lh_rec_dma lh_rec_dma_e2e_fv u_e2e (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (i_cfg),
    .i_mrec_valid (i_mrec_valid),
    .i_mrec       (i_mrec),
    .i_hrec_valid (i_hrec_valid),
    .o_hrec_ready (o_hrec_ready),
    .i_hrec       (i_hrec),
    .accept       ({u_intake.g_srcq[1].u_srcq.accept, u_intake.g_srcq[0].u_srcq.accept}),
    .freeze       ({u_intake.g_srcq[1].u_srcq.freeze, u_intake.g_srcq[0].u_srcq.freeze}),
    .q_pop        (q_pop),
    .q_data       (q_data),
    .discard      (discard),
    .issue_data   (u_burst.issue_data),
    .issue_wb     (u_burst.issue_wb),
    .b_data       (b_data),
    .b_wb         (b_wb),
    .o_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .o_axi_wvalid (o_axi_wvalid),
    .i_axi_wready (i_axi_wready),
    .o_axi_wdata  (o_axi_wdata),
    .o_axi_wlast  (o_axi_wlast),
    .i_axi_bvalid (i_axi_bvalid),
    .o_axi_bready (o_axi_bready),
    .o_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready),
    .i_axi_rvalid (i_axi_rvalid),
    .i_axi_rlast  (i_axi_rlast),
    .ring_mask_r  (ring_mask_r)
);

`else

// Ring indices, with the intake and main FIFO cut
module lh_rec_dma_e2e_fv (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input lh_pkg::dma_cfg_t                        i_cfg,
    input logic                                    q_push,
    input logic [lh_rec_dma_pkg::MAIN_COUNT_W-1:0] q_count,
    input logic                                    q_valid,
    input logic                                    q_pop,
    input logic                                    o_axi_awvalid,
    input logic                                    i_axi_awready,
    input logic                                    o_axi_wvalid,
    input logic                                    i_axi_wready,
    input logic                                    o_axi_wlast,
    input logic                                    i_axi_bvalid,
    input logic                                    o_axi_bready,
    input logic                                    o_axi_arvalid,
    input logic                                    i_axi_arready,
    input logic                                    i_axi_rvalid,
    input logic                                    i_axi_rlast,
    input logic [                            15:0] head,
    input logic [                            15:0] fetch_idx,
    input logic [                            15:0] tail_copy,
    input logic [                            15:0] ring_mask_r
);

  import lh_rec_dma_pkg::*;

  logic checking;
  logic [7:0] aw_open_r;
  logic [7:0] w_open_r;

  lh_rec_dma_e2e_env u_env (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .ring_log2    (i_cfg.ring_log2),
      .tail         (i_cfg.tail & ring_mask_r),
      .tail_wr      (i_cfg.tail_wr),
      .head         (head),
      .tail_copy    (tail_copy),
      .ring_mask_r  (ring_mask_r),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rvalid (i_axi_rvalid),
      .i_axi_rlast  (i_axi_rlast),
      .checking     (checking),
      .aw_open_r    (aw_open_r),
      .w_open_r     (w_open_r)
  );

  // Main FIFO, as its own proof shows: the count moves with the pushes and pops, a head only with a
  // record, and pushed only below its depth as the intake proof shows
  logic [MAIN_COUNT_W-1:0] q_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_count_r <= '0;
    end else begin
      q_count_r <= q_count_r + MAIN_COUNT_W'(q_push) - MAIN_COUNT_W'(q_pop);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assume (q_count == q_count_r);
    end
    if (checking) begin
      assume (!q_push || int'(q_count_r) < MAIN_DEPTH);
      assume (!q_valid || q_count_r != '0);
    end
  end

  // Ring distance from start to stop
  function automatic logic [15:0] ring_dist(input logic [15:0] start, input logic [15:0] stop);
    return (stop - start) & ring_mask_r;
  endfunction

  always_comb begin
    if (checking) begin
      // The head never passes the fetch index, and the fetch index never passes the tail
      a_head_mask : assert ((head & ~ring_mask_r) == '0);
      a_index_mask : assert ((fetch_idx & ~ring_mask_r) == '0 && (tail_copy & ~ring_mask_r) == '0);
      a_head_fetch : assert (ring_dist(head, fetch_idx) <= ring_dist(head, tail_copy));
    end
  end

  // Reachability, with the head's moves counted up to four
  logic [2:0] head_moves_r;
  logic [15:0] head_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_last_r  <= '0;
      head_moves_r <= '0;
    end else begin
      head_last_r <= head;
    end
    if (i_rst_n && head != head_last_r && head_moves_r != 3'd4) begin
      head_moves_r <= head_moves_r + 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      c_head_moves : cover (head_moves_r == 3'd1 && fetch_idx != head);
      c_head_wrap : cover (head_moves_r == 3'(ring_mask_r + 1'b1) && head == '0);
      c_fetch_full : cover (ring_dist(head, tail_copy) == ring_mask_r && fetch_idx == tail_copy);
    end
  end

endmodule

bind lh_rec_dma lh_rec_dma_e2e_fv u_e2e (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (i_cfg),
    .q_push       (q_push),
    .q_count      (q_count),
    .q_valid      (q_valid),
    .q_pop        (q_pop),
    .o_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .o_axi_wvalid (o_axi_wvalid),
    .i_axi_wready (i_axi_wready),
    .o_axi_wlast  (o_axi_wlast),
    .i_axi_bvalid (i_axi_bvalid),
    .o_axi_bready (o_axi_bready),
    .o_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready),
    .i_axi_rvalid (i_axi_rvalid),
    .i_axi_rlast  (i_axi_rlast),
    .head         (head),
    .fetch_idx    (u_fetch.fetch_idx_r),
    .tail_copy    (u_fetch.tail_r),
    .ring_mask_r  (ring_mask_r)
);

`endif
