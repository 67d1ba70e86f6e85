// Proof checker of lh_rec_dma_burst: outstanding bursts and exactly-once writing of queued records
module lh_rec_dma_burst_fv
  import lh_rec_dma_pkg::MAIN_COUNT_W;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_running,
    input logic                  i_b_data,
    input logic                  i_b_wb,
    input logic                  i_q_push,
    input logic                  i_q_valid,
    input lh_rec_dma_pkg::qent_t i_q_data,
    input logic                  o_q_pop,
    input logic                  o_discard,
    input logic                  o_axi_awvalid,
    input logic                  i_axi_awready,
    input logic [           7:0] o_axi_awlen,
    input logic                  o_axi_wvalid,
    input logic                  i_axi_wready,
    input logic                  o_axi_wlast,
    input logic [           5:0] o_data_out,
    input logic [           2:0] o_wb_out,
    input logic                  issue_data,
    input logic                  issue_wb,
    input logic [           3:0] len,
    input logic                  w_load_rec,
    input logic [           3:0] w_beat_r,
    input logic [           3:0] w_data_cmds_r,
    input logic [MAIN_COUNT_W-1:0] unassigned_r,
    input logic [ lh_pkg::AXI_DATA_W-1:0] o_axi_wdata,
    input logic [           3:0] wcmd_count,
    input logic [           2:0] wcmd_rd_ptr,
    input logic [           2:0] wcmd_wr_ptr,
    input lh_rec_dma_pkg::wcmd_t wcmd_entries[8]
);

  import lh_pkg::*;
  import lh_rec_dma_pkg::*;

  localparam int WCMD_DEPTH = 8;

  logic started_r = 1'b0;
  logic checking;

  // Bursts issued and not yet answered
  logic [6:0] data_open_r;
  logic [3:0] wb_open_r;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_open_r <= '0;
      wb_open_r   <= '0;
    end else begin
      data_open_r <= data_open_r + 7'(issue_data) - 7'(i_b_data);
      wb_open_r   <= wb_open_r + 4'(issue_wb) - 4'(i_b_wb);
    end
  end

  // A B response answers an issued write, one per cycle
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!(i_b_data && i_b_wb));
      assume (!i_b_data || data_open_r != '0);
      assume (!i_b_wb || wb_open_r != '0);
    end
  end

  always_comb begin
    if (checking) begin
      // Outstanding bounds
      a_data_bound : assert (int'(data_open_r) <= MAX_DATA_BURSTS);
      a_wb_bound : assert (int'(wb_open_r) <= MAX_WB_BURSTS);
      a_data_count : assert (o_data_out == 6'(data_open_r));
      a_wb_count : assert (o_wb_out == 3'(wb_open_r));
      a_one_issue : assert (!(issue_data && issue_wb));
    end
  end

  // The record properties cost more, so they run as a task of their own
`ifdef BURST_RECORDS
  // Main FIFO in front of the unit, with the pops the unit makes
  logic [MAIN_COUNT_W-1:0] q_count_r;
  logic [7:0] assigned_r;
  logic [7:0] queued_beats;
  int queued_cmds;
  wcmd_t entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_count_r  <= '0;
      assigned_r <= '0;
    end else begin
      q_count_r  <= q_count_r + MAIN_COUNT_W'(i_q_push) - MAIN_COUNT_W'(o_q_pop);
      assigned_r <= assigned_r + (issue_data ? 8'(len) : 8'd0) - 8'(w_load_rec);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!i_q_valid || q_count_r != '0);
      assume (!i_q_push || int'(q_count_r) < MAIN_DEPTH);
    end
  end

  // Beats of the data commands still waiting for W
  logic beats_legal;

  always_comb begin
    queued_beats = '0;
    queued_cmds  = 0;
    beats_legal  = 1'b1;
    for (int index = 0; index < WCMD_DEPTH; index++) begin
      entry = wcmd_entries[3'(wcmd_rd_ptr + 3'(index))];
      if (index < int'(wcmd_count) && !entry.wb) begin
        queued_beats = queued_beats + 8'(entry.beats);
        queued_cmds  = queued_cmds + 1;
        beats_legal  = beats_legal && (entry.beats != '0) && (int'(entry.beats) <= BURST_BEATS);
      end
    end
    entry = wcmd_entries[wcmd_rd_ptr];
  end

  // Followed record, picked freely at its push
  logic pick;
  logic track_r;
  logic [MAIN_COUNT_W-1:0] ahead_r;
  qent_t track_data_r;
  logic track_head;
  logic track_leaves;
  logic written_r;
  logic [AXI_DATA_W-1:0] written_data_r;

  assign track_head = track_r && (ahead_r == '0);
  assign track_leaves = track_head && o_q_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (track_leaves) begin
      track_r <= 1'b0;
    end else if (!track_r && pick && i_q_push) begin
      track_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!track_r) begin
      ahead_r <= q_count_r - MAIN_COUNT_W'(o_q_pop);
    end else if (o_q_pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  // Free but fixed data of the followed record
  always_ff @(posedge i_clk) begin
    track_data_r <= track_data_r;
  end

  always_comb begin
    if (started_r && i_rst_n && track_head && i_q_valid) begin
      assume (i_q_data == track_data_r);
    end
  end

  always_ff @(posedge i_clk) begin
    written_r      <= i_rst_n && track_leaves && w_load_rec;
    written_data_r <= track_data_r.rec;
  end

  always_comb begin
    if (checking) begin
      // Every queued record is in exactly one of: not yet in a burst, in a burst and not yet on W
      a_records : assert (8'(unassigned_r) + assigned_r == 8'(q_count_r));
      a_assigned : assert (assigned_r == queued_beats - 8'(w_beat_r));
      a_data_cmds : assert (int'(w_data_cmds_r) == queued_cmds);
      a_pop_valid : assert (!o_q_pop || i_q_valid);
      a_wcmd_count : assert (int'(wcmd_count) <= WCMD_DEPTH);
      a_wcmd_ptr : assert (3'(wcmd_wr_ptr - wcmd_rd_ptr) == 3'(wcmd_count));
      a_beats_legal : assert (beats_legal);
      a_beat_head :
      assert ((w_beat_r == '0) || (wcmd_count != '0 && !entry.wb && w_beat_r < entry.beats));

      // A record leaves once, either as a W beat or as a counted discard
      a_one_way : assert (!(w_load_rec && o_discard));
      a_pop_way : assert (o_q_pop == (w_load_rec || o_discard));
      a_discard_free : assert (!o_discard || assigned_r == '0);
      a_track_ahead : assert (!track_r || ahead_r < q_count_r);
      if (written_r) begin
        a_written : assert (o_axi_wvalid && o_axi_wdata == written_data_r);
      end
    end
  end

  always_comb begin
    if (checking) begin
      c_written : cover (written_r);
      c_discard : cover (track_leaves && o_discard);
    end
  end
`endif

  // Reachability of both bounds
  always_comb begin
    if (checking) begin
      c_data_full : cover (int'(data_open_r) == MAX_DATA_BURSTS && i_b_data);
      c_wb_full : cover (int'(wb_open_r) == MAX_WB_BURSTS);
    end
  end

endmodule

bind lh_rec_dma_burst lh_rec_dma_burst_fv u_fv (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_running    (i_running),
    .i_b_data     (i_b_data),
    .i_b_wb       (i_b_wb),
    .i_q_push     (i_q_push),
    .i_q_valid    (i_q_valid),
    .i_q_data     (i_q_data),
    .o_q_pop      (o_q_pop),
    .o_discard    (o_discard),
    .o_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .o_axi_awlen  (o_axi_awlen),
    .o_axi_wvalid (o_axi_wvalid),
    .i_axi_wready (i_axi_wready),
    .o_axi_wlast  (o_axi_wlast),
    .o_data_out   (o_data_out),
    .o_wb_out     (o_wb_out),
    .issue_data   (issue_data),
    .issue_wb     (issue_wb),
    .len          (len),
    .w_load_rec   (w_load_rec),
    .w_beat_r     (w_beat_r),
    .w_data_cmds_r(w_data_cmds_r),
    .unassigned_r (unassigned_r),
    .o_axi_wdata  (o_axi_wdata),
    .wcmd_count   (u_wcmd.count_r),
    .wcmd_rd_ptr  (u_wcmd.rd_ptr_r),
    .wcmd_wr_ptr  (u_wcmd.wr_ptr_r),
    .wcmd_entries (u_wcmd.entries_r)
);
