// Proof checker of lh_rec_dma_burst: outstanding bursts, exactly-once writing of queued records, AXI4 write rules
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
    input logic                  i_head_valid,
    input logic                  i_head_bad,
    input logic [lh_pkg::AXI_ADDR_W-1:0] i_head_addr,
    input logic [lh_pkg::AXI_ADDR_W-1:0] i_wb_addr,
    input logic                  o_axi_awvalid,
    input logic                  i_axi_awready,
    input logic [lh_pkg::AXI_ADDR_W-1:0] o_axi_awaddr,
    input logic [           7:0] o_axi_awlen,
    input logic                  o_axi_wvalid,
    input logic                  i_axi_wready,
    input logic [lh_pkg::AXI_STRB_W-1:0] o_axi_wstrb,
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
    input logic                  open_valid_r,
    input logic [lh_pkg::AXI_ADDR_W-1:0] open_addr_r,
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

  // AXI4 write rules at the AW and W ports run as a task of their own
`ifdef BURST_AXI
  logic aw_fire;
  logic w_fire;
  logic w_last_fire;
  logic [AXI_ADDR_W-1:0] issue_addr;

  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign w_fire = o_axi_wvalid && i_axi_wready;
  assign w_last_fire = w_fire && o_axi_wlast;
  assign issue_addr = issue_wb ? i_wb_addr : open_addr_r;

  // The fetch marks a descriptor bad when its buffer is not 256-byte aligned
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!(i_head_valid && !i_head_bad) || i_head_addr[7:0] == '0);
    end
  end

  // Channel state of the previous cycle
  logic aw_wait_r;
  logic [AXI_ADDR_W-1:0] aw_addr_prev_r;
  logic [7:0] aw_len_prev_r;
  logic w_wait_r;
  logic [AXI_DATA_W-1:0] w_data_prev_r;
  logic [AXI_STRB_W-1:0] w_strb_prev_r;
  logic w_last_prev_r;

  always_ff @(posedge i_clk) begin
    aw_wait_r      <= i_rst_n && o_axi_awvalid && !i_axi_awready;
    aw_addr_prev_r <= o_axi_awaddr;
    aw_len_prev_r  <= o_axi_awlen;
    w_wait_r       <= i_rst_n && o_axi_wvalid && !i_axi_wready;
    w_data_prev_r  <= o_axi_wdata;
    w_strb_prev_r  <= o_axi_wstrb;
    w_last_prev_r  <= o_axi_wlast;
  end

  // Bursts issued whose last W beat has not been taken, and the kind of the command on AW
  logic [4:0] w_open_r;
  logic aw_wb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_open_r <= '0;
    end else begin
      w_open_r <= w_open_r + 5'(issue_data || issue_wb) - 5'(w_last_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_data || issue_wb) begin
      aw_wb_r <= issue_wb;
    end
  end

  // Followed burst, picked freely as it issues, with the W bursts ahead of it
  logic pick_burst;
  logic aw_track_r;
  logic w_track_r;
  logic [4:0] w_ahead_r;
  logic [3:0] w_beats_r;
  logic [7:0] track_len_r;
  logic [AXI_ADDR_W-1:0] track_addr_r;
  logic track_wb_r;
  logic track_w_now;
  logic [2:0] track_slot;
  logic track_queued;
  wcmd_t track_entry;

  assign track_w_now = w_track_r && (w_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_track_r <= 1'b0;
      w_track_r  <= 1'b0;
    end else if (!w_track_r && !aw_track_r && pick_burst && (issue_data || issue_wb)) begin
      aw_track_r <= 1'b1;
      w_track_r  <= 1'b1;
    end else begin
      if (aw_fire) begin
        aw_track_r <= 1'b0;
      end
      if (track_w_now && w_last_fire) begin
        w_track_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!w_track_r && !aw_track_r) begin
      track_len_r  <= issue_wb ? 8'd0 : 8'(len) - 8'd1;
      track_addr_r <= issue_addr;
      track_wb_r   <= issue_wb;
    end
    if (!w_track_r) begin
      w_ahead_r <= w_open_r - 5'(w_last_fire);
      w_beats_r <= '0;
    end else begin
      if (w_last_fire && w_ahead_r != '0) begin
        w_ahead_r <= w_ahead_r - 1'b1;
      end
      if (track_w_now && w_fire) begin
        w_beats_r <= w_beats_r + 1'b1;
      end
    end
  end

  // Where the followed command waits for its beats: in the command FIFO behind the ones ahead of it, or,
  // once its last beat is loaded, on W
  assign track_queued = !(track_w_now && o_axi_wvalid && o_axi_wlast);
  assign track_slot = 3'(w_ahead_r) - 3'(o_axi_wvalid && o_axi_wlast && w_ahead_r != '0);
  assign track_entry = wcmd_entries[3'(wcmd_rd_ptr + track_slot)];

  // Every queued command has 1 to 8 beats, and a write-back exactly one
  logic cmds_legal;
  wcmd_t head_entry;
  wcmd_t cmd;

  always_comb begin
    cmds_legal = 1'b1;
    for (int index = 0; index < WCMD_DEPTH; index++) begin
      cmd = wcmd_entries[3'(wcmd_rd_ptr + 3'(index))];
      if (index < int'(wcmd_count)) begin
        cmds_legal = cmds_legal && (cmd.beats != '0) && (int'(cmd.beats) <= BURST_BEATS)
            && (!cmd.wb || cmd.beats == BEAT_W'(1));
      end
    end
    head_entry = wcmd_entries[wcmd_rd_ptr];
  end

  always_comb begin
    if (checking) begin
      // Valid and payload hold until ready
      if (aw_wait_r) begin
        a_aw_hold : assert (o_axi_awvalid && o_axi_awaddr == aw_addr_prev_r && o_axi_awlen == aw_len_prev_r);
      end
      if (w_wait_r) begin
        a_w_hold :
        assert (o_axi_wvalid && o_axi_wdata == w_data_prev_r && o_axi_wstrb == w_strb_prev_r
            && o_axi_wlast == w_last_prev_r);
      end

      // A data burst is beat aligned and stays within 256 bytes, so it never crosses 4 KB, and a write-back is
      // a single beat
      if (o_axi_awvalid && !aw_wb_r) begin
        a_aw_align : assert (o_axi_awaddr[BEAT_SHIFT-1:0] == '0);
        a_aw_segment :
        assert (9'(o_axi_awaddr[7:0]) + ((9'(o_axi_awlen) + 9'd1) << BEAT_SHIFT) <= 9'd256);
      end
      if (o_axi_awvalid && aw_wb_r) begin
        a_aw_wb_single : assert (o_axi_awlen == '0);
      end

      // No W beat outside an issued burst
      a_w_owned : assert (!o_axi_wvalid || w_open_r != '0);

      // The followed burst waits on AW as issued, and its W burst, after exactly the bursts issued before it,
      // has AWLEN + 1 beats with WLAST on the last one only
      if (aw_track_r) begin
        a_track_aw : assert (o_axi_awvalid && o_axi_awlen == track_len_r && o_axi_awaddr == track_addr_r);
      end
      if (track_w_now) begin
        a_track_beats : assert (8'(w_beats_r) <= track_len_r);
        if (o_axi_wvalid) begin
          a_track_last : assert (o_axi_wlast == (8'(w_beats_r) == track_len_r));
        end
      end

      // Induction: issued bursts against the command FIFO and W, and the followed command's place and shape
      a_w_open : assert (w_open_r == 5'(wcmd_count) + 5'(o_axi_wvalid && o_axi_wlast));
      a_open_align : assert (!open_valid_r || open_addr_r[BEAT_SHIFT-1:0] == '0);
      a_aw_kind : assert (!aw_track_r || aw_wb_r == track_wb_r);
      a_track_ahead : assert (!w_track_r || w_ahead_r < w_open_r);
      a_track_started : assert (!w_track_r || w_ahead_r == '0 || w_beats_r == '0);
      if (w_track_r && track_queued) begin
        a_track_entry :
        assert (track_entry.wb == track_wb_r && 8'(track_entry.beats) == track_len_r + 8'd1);
        if (track_slot == '0 && !track_wb_r) begin
          a_track_loaded : assert (w_beat_r == w_beats_r + 4'(track_w_now && o_axi_wvalid));
        end
      end
      if (w_track_r) begin
        a_track_len : assert (track_len_r < 8'(BURST_BEATS) && (!track_wb_r || track_len_r == '0));
      end
      a_cmds_legal : assert (cmds_legal);
      a_beat_head_axi :
      assert ((w_beat_r == '0) || (wcmd_count != '0 && !head_entry.wb && w_beat_r < head_entry.beats));
      a_wcmd_count_axi : assert (int'(wcmd_count) <= WCMD_DEPTH);
      a_wcmd_ptr_axi : assert (3'(wcmd_wr_ptr - wcmd_rd_ptr) == 3'(wcmd_count));
    end
  end

  always_comb begin
    if (checking) begin
      c_full_burst : cover (track_w_now && w_last_fire && track_len_r == 8'd7);
      c_aw_stall : cover (aw_track_r && aw_wait_r);
      c_w_stall : cover (track_w_now && w_wait_r && !o_axi_wlast);
      c_w_before_aw : cover (aw_track_r && track_w_now && w_fire);
      c_wb_behind : cover (track_w_now && track_wb_r && w_last_fire && w_ahead_r == '0 && w_open_r > 5'd1);
    end
  end
`endif

  // AXI4 asks for AWVALID and WVALID low in every cycle of reset
`ifdef BURST_AXI_RESET
  always_comb begin
    if (started_r && !i_rst_n) begin
      a_reset_quiet : assert (!o_axi_awvalid && !o_axi_wvalid);
    end
  end
`endif

  // Reachability of both bounds, left to the other cover task when the AXI rules are checked
`ifndef BURST_AXI
  always_comb begin
    if (checking) begin
      c_data_full : cover (int'(data_open_r) == MAX_DATA_BURSTS && i_b_data);
      c_wb_full : cover (int'(wb_open_r) == MAX_WB_BURSTS);
    end
  end
`endif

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
    .i_head_valid (i_head_valid),
    .i_head_bad   (i_head_bad),
    .i_head_addr  (i_head_addr),
    .i_wb_addr    (i_wb_addr),
    .o_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .o_axi_awaddr (o_axi_awaddr),
    .o_axi_awlen  (o_axi_awlen),
    .o_axi_wvalid (o_axi_wvalid),
    .i_axi_wready (i_axi_wready),
    .o_axi_wstrb  (o_axi_wstrb),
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
    .open_valid_r (open_valid_r),
    .open_addr_r  (open_addr_r),
    .o_axi_wdata  (o_axi_wdata),
    .wcmd_count   (u_wcmd.count_r),
    .wcmd_rd_ptr  (u_wcmd.rd_ptr_r),
    .wcmd_wr_ptr  (u_wcmd.wr_ptr_r),
    .wcmd_entries (u_wcmd.entries_r)
);
