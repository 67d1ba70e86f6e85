// Concurrent assertions of the lh_rec_dma proof, for simulation
module lh_rec_dma_sva (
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

  logic aw_wb_r;
  logic aw_take;
  logic b_take;
  logic w_last_take;
  logic [6:0] data_open_r;
  logic [3:0] wb_open_r;
  logic [6:0] aw_open_r;
  logic [6:0] w_open_r;
  logic [MAIN_COUNT_W-1:0] q_count_r;
  weights_t lost_sum_r;
  weights_t lost_now;
  logic [N_FEEDS-1:0][CNT_W-1:0] drop_sum_r;
  logic [CNT_W-1:0] loss_made_sum_r;
  int unsigned discards_seen;
  int unsigned loss_discards_seen;
  int unsigned cpl_losses_seen;
  int unsigned data_answered;
  int unsigned wb_answered;

  assign aw_take = o_axi_awvalid && i_axi_awready;
  assign b_take = i_axi_bvalid && o_axi_bready;
  assign w_last_take = o_axi_wvalid && i_axi_wready && o_axi_wlast;

  // Writes at the ports by kind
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
      q_count_r   <= '0;
    end else begin
      data_open_r <= data_open_r + 7'(aw_take && !aw_wb_r) - 7'(b_data);
      wb_open_r   <= wb_open_r + 4'(aw_take && aw_wb_r) - 4'(b_wb);
      aw_open_r   <= aw_open_r + 7'(aw_take) - 7'(b_take);
      w_open_r    <= w_open_r + 7'(w_last_take) - 7'(b_take);
      q_count_r   <= q_count_r + MAIN_COUNT_W'(q_push) - MAIN_COUNT_W'(q_pop);
    end
  end

  // Loss events and the counters they must reach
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

  // Traffic seen, for the test's closing check
  initial begin
    discards_seen = 0;
    loss_discards_seen = 0;
    cpl_losses_seen = 0;
    data_answered = 0;
    wb_answered = 0;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      discards_seen <= discards_seen + 32'(discard);
      loss_discards_seen <= loss_discards_seen + 32'(discard && q_data.loss);
      cpl_losses_seen <= cpl_losses_seen + 32'(cpl_lost_valid);
      data_answered <= data_answered + 32'(b_data);
      wb_answered <= wb_answered + 32'(b_wb);
    end
  end

  // The proof's assumptions on the cut sub-units and the memory, checked here on the real ones
  a_lost_offered :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) in_lost == (i_mrec_valid & {N_FEEDS{!running}}));
  a_drop_offered :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (in_drop & ~(i_mrec_valid & {N_FEEDS{running}})) == '0);
  a_q_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) q_count == q_count_r);
  a_q_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) q_push |-> int'(q_count_r) < MAIN_DEPTH);
  a_q_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) q_valid |-> q_count_r != '0);
  a_b_one :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(b_data && b_wb));
  a_b_decoded :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (b_data || b_wb) == b_take);
  a_b_data_kind :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) b_data |-> data_open_r != '0);
  a_b_wb_kind :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) b_wb |-> wb_open_r != '0);
  a_b_legal :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) b_take |-> aw_open_r != '0 && w_open_r != '0);

  // Every loss event reaches its source's counter once, with its weight
  for (genvar source = 0; source < N_REC_SRC; source++) begin : g_lost
    a_lost_count :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        lost_sum_r[source] == cnt_lost_r[source] + lost_in_r[source] + lost_discard_r[source]);
  end

  // Drops and loss records counted once each
  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_drop
    a_drop_count :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) cnt_drop_r[feed] == drop_sum_r[feed]);
  end
  a_loss_records :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) cnt_loss_records_r == loss_made_sum_r);

  // A discarded record is counted with its source and weight
  a_discard_stopped :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) discard |-> !running);
  a_discard_src :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) discard |-> discard_src == q_data.src);
  a_discard_weight :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      discard |-> discard_weight == (q_data.loss ? q_data.rec[LOSS_COUNT_LSB+:CNT_W] : CNT_W'(1)));

  // Writes outstanding at the ports, by kind
  a_data_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(data_open_r) <= MAX_DATA_BURSTS);
  a_wb_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(wb_open_r) <= MAX_WB_BURSTS);
  a_data_out_max :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(data_out) <= MAX_DATA_BURSTS);
  a_wb_out_max :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(wb_out) <= MAX_WB_BURSTS);
  a_data_out :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      7'(data_out) == data_open_r + 7'(o_axi_awvalid && !aw_wb_r));
  a_wb_out :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      4'(wb_out) == wb_open_r + 4'(o_axi_awvalid && aw_wb_r));
  a_wb_single :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_axi_awvalid && aw_wb_r |-> o_axi_awlen == '0);

endmodule

bind lh_rec_dma lh_rec_dma_sva u_sva (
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
