// Concurrent assertions of the lh_rec_dma_burst proof, for simulation
module lh_rec_dma_burst_sva
  import lh_rec_dma_pkg::MAIN_COUNT_W;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_b_data,
    input logic                             i_b_wb,
    input logic                             i_q_push,
    input logic                             i_q_valid,
    input lh_rec_dma_pkg::qent_t            i_q_data,
    input logic                             o_q_pop,
    input logic                             o_discard,
    input logic                             o_axi_wvalid,
    input logic [lh_pkg::AXI_DATA_W-1:0]    o_axi_wdata,
    input logic [                     5:0]  o_data_out,
    input logic [                     2:0]  o_wb_out,
    input logic                             issue_data,
    input logic                             issue_wb,
    input logic [                     3:0]  len,
    input logic                             w_load_rec,
    input logic [                     3:0]  w_beat_r,
    input logic [                     3:0]  w_data_cmds_r,
    input logic [        MAIN_COUNT_W-1:0]  unassigned_r,
    input logic [                     3:0]  wcmd_count,
    input logic [                     2:0]  wcmd_rd_ptr,
    input lh_rec_dma_pkg::wcmd_t            wcmd_entries[8]
);

  import lh_pkg::*;
  import lh_rec_dma_pkg::*;

  localparam int WCMD_DEPTH = 8;

  logic [6:0] data_open_r;
  logic [3:0] wb_open_r;
  logic [MAIN_COUNT_W-1:0] q_count_r;
  logic [7:0] assigned_r;
  logic [7:0] queued_beats;
  int queued_cmds;
  wcmd_t entry;
  wcmd_t head;

  logic [15:0] lfsr_r;
  logic track_r;
  logic [MAIN_COUNT_W-1:0] ahead_r;
  qent_t track_data_r;
  logic track_head;
  logic track_leaves;
  int unsigned tracked_written;
  int unsigned tracked_discarded;

  // Bursts issued and not yet answered, records not yet on W
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_open_r <= '0;
      wb_open_r   <= '0;
      q_count_r   <= '0;
      assigned_r  <= '0;
    end else begin
      data_open_r <= data_open_r + 7'(issue_data) - 7'(i_b_data);
      wb_open_r   <= wb_open_r + 4'(issue_wb) - 4'(i_b_wb);
      q_count_r   <= q_count_r + MAIN_COUNT_W'(i_q_push) - MAIN_COUNT_W'(o_q_pop);
      assigned_r  <= assigned_r + (issue_data ? 8'(len) : 8'd0) - 8'(w_load_rec);
    end
  end

  always_comb begin
    queued_beats = '0;
    queued_cmds  = 0;
    for (int index = 0; index < WCMD_DEPTH; index++) begin
      entry = wcmd_entries[3'(wcmd_rd_ptr+3'(index))];
      if (index < int'(wcmd_count) && !entry.wb) begin
        queued_beats = queued_beats + 8'(entry.beats);
        queued_cmds  = queued_cmds + 1;
      end
    end
    head = wcmd_entries[wcmd_rd_ptr];
  end

  // Followed record, picked by an LFSR and picked again once it leaves
  assign track_head   = track_r && (ahead_r == '0);
  assign track_leaves = track_head && o_q_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r  <= 16'hB00F;
      track_r <= 1'b0;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
      if (track_leaves) begin
        track_r <= 1'b0;
      end else if (!track_r && i_q_push && lfsr_r[0]) begin
        track_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!track_r) begin
      ahead_r <= q_count_r - MAIN_COUNT_W'(o_q_pop);
    end else if (o_q_pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  // The followed record's data is taken as it reaches the head
  logic head_seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !track_r || track_leaves) begin
      head_seen_r <= 1'b0;
    end else if (track_head && i_q_valid) begin
      head_seen_r <= 1'b1;
    end
    if (track_head && i_q_valid && !head_seen_r) begin
      track_data_r <= i_q_data;
    end
  end

  initial begin
    tracked_written = 0;
    tracked_discarded = 0;
  end
  always_ff @(posedge i_clk) begin
    if (i_rst_n && track_leaves && w_load_rec) begin
      tracked_written <= tracked_written + 1;
    end
    if (i_rst_n && track_leaves && o_discard) begin
      tracked_discarded <= tracked_discarded + 1;
    end
  end

  // Environment: responses answer issued writes, and the record FIFO is honest
  a_b_one :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(i_b_data && i_b_wb));
  a_b_data_issued :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_b_data |-> data_open_r != '0);
  a_b_wb_issued :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_b_wb |-> wb_open_r != '0);
  a_q_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_q_valid |-> q_count_r != '0);
  a_q_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_q_push |-> int'(q_count_r) < MAIN_DEPTH);
  a_q_head_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      track_head && head_seen_r |-> i_q_data == track_data_r);

  // Outstanding bounds
  a_data_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(data_open_r) <= MAX_DATA_BURSTS);
  a_wb_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(wb_open_r) <= MAX_WB_BURSTS);
  a_data_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_data_out == 6'(data_open_r));
  a_wb_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_wb_out == 3'(wb_open_r));
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(issue_data && issue_wb));

  // Every queued record is either not yet in a burst or in one and not yet on W
  a_records :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      8'(unassigned_r) + assigned_r == 8'(q_count_r));
  a_assigned :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) assigned_r == queued_beats - 8'(w_beat_r));
  a_data_cmds :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(w_data_cmds_r) == queued_cmds);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_q_pop |-> i_q_valid);
  a_beat_head :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      w_beat_r != '0 |-> wcmd_count != '0 && !head.wb && w_beat_r < head.beats);

  // A record leaves once, as a W beat or as a counted discard
  a_one_way :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(w_load_rec && o_discard));
  a_pop_way :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_q_pop == (w_load_rec || o_discard));
  a_discard_free :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_discard |-> assigned_r == '0);
  a_track_ahead :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) track_r |-> ahead_r < q_count_r);
  a_written :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && track_leaves && w_load_rec |=> o_axi_wvalid && o_axi_wdata == $past(
      i_q_data.rec
  ));

endmodule

bind lh_rec_dma_burst lh_rec_dma_burst_sva u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_b_data     (i_b_data),
    .i_b_wb       (i_b_wb),
    .i_q_push     (i_q_push),
    .i_q_valid    (i_q_valid),
    .i_q_data     (i_q_data),
    .o_q_pop      (o_q_pop),
    .o_discard    (o_discard),
    .o_axi_wvalid (o_axi_wvalid),
    .o_axi_wdata  (o_axi_wdata),
    .o_data_out   (o_data_out),
    .o_wb_out     (o_wb_out),
    .issue_data   (issue_data),
    .issue_wb     (issue_wb),
    .len          (len),
    .w_load_rec   (w_load_rec),
    .w_beat_r     (w_beat_r),
    .w_data_cmds_r(w_data_cmds_r),
    .unassigned_r (unassigned_r),
    .wcmd_count   (u_wcmd.count_r),
    .wcmd_rd_ptr  (u_wcmd.rd_ptr_r),
    .wcmd_entries (u_wcmd.entries_r)
);
