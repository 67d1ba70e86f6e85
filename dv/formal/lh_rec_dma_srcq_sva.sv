// Concurrent assertions of the lh_rec_dma_srcq proof, for simulation
module lh_rec_dma_srcq_sva #(
    parameter  int DEPTH   = 16,
    localparam int LEVEL_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_running,
    input logic                       i_rec_valid,
    input lh_pkg::rec_t               i_rec,
    input logic         [LEVEL_W-1:0] o_level,
    input logic                       o_head_valid,
    input lh_pkg::rec_t               o_head,
    input logic                       o_head_loss,
    input logic                       i_head_pop,
    input logic                       o_lost,
    input logic                       o_drop,
    input logic                       o_loss_made,
    input logic                       o_empty,
    input logic                       accept,
    input logic                       queue_ready,
    input logic                       open_any,
    input logic         [       31:0] open_count,
    input logic                       slot_valid_r,
    input logic         [LEVEL_W-1:0] slot_ahead_r,
    input logic         [       31:0] slot_count,
    input logic         [  PTR_W-1:0] queue_rd_ptr,
    input lh_pkg::rec_t               queue_entries[DEPTH]
);

  import lh_pkg::*;

  localparam int ITEM_W = LEVEL_W + 1;

  logic pop_loss;
  logic [31:0] head_count;
  rec_loss_t head_as_loss;
  logic [ITEM_W-1:0] items_r;
  logic [31:0] run_r;
  logic [31:0] owed_r;
  logic [15:0] lfsr_r;
  logic pick;
  logic pick_loss;
  logic track_r;
  logic track_loss_r;
  rec_t track_rec_r;
  logic [31:0] track_count_r;
  logic [ITEM_W-1:0] ahead_r;
  logic slot_before;
  logic [ITEM_W-1:0] queue_pos;
  logic [PTR_W-1:0] queue_slot;
  int unsigned tracked_records;
  int unsigned tracked_losses;

  assign pop_loss = i_head_pop && o_head_loss;
  assign head_as_loss = rec_loss_t'(o_head);
  assign head_count = head_as_loss.count;
  assign pick = lfsr_r[0];
  assign pick_loss = lfsr_r[1];

  // Items held, drops since the interval last moved, and drops owed to loss records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      items_r <= '0;
      run_r   <= '0;
      owed_r  <= '0;
    end else begin
      items_r <= items_r + ITEM_W'(accept) + ITEM_W'(o_loss_made) - ITEM_W'(i_head_pop);
      if (o_loss_made) begin
        run_r <= '0;
      end else if (o_drop) begin
        run_r <= run_r + 1'b1;
      end
      owed_r <= owed_r + 32'(o_drop) - (pop_loss ? head_count : '0);
    end
  end

  // Followed item, picked by an LFSR and picked again once it leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r  <= 16'h1D0F;
      track_r <= 1'b0;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
      if (!track_r && pick && o_loss_made && pick_loss) begin
        track_r       <= 1'b1;
        track_loss_r  <= 1'b1;
        track_count_r <= run_r;
        ahead_r       <= items_r - ITEM_W'(i_head_pop);
      end else if (!track_r && pick && accept && !(o_loss_made && pick_loss)) begin
        track_r      <= 1'b1;
        track_loss_r <= 1'b0;
        track_rec_r  <= i_rec;
        ahead_r      <= items_r - ITEM_W'(i_head_pop) + ITEM_W'(o_loss_made);
      end else if (track_r && i_head_pop) begin
        if (ahead_r == '0) begin
          track_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end
  end

  // Followed items seen leaving, for the testbench
  always @(posedge i_clk) begin
    if (i_rst_n && track_r && i_head_pop && ahead_r == '0) begin
      if (track_loss_r) begin
        tracked_losses <= tracked_losses + 1;
      end else begin
        tracked_records <= tracked_records + 1;
      end
    end
  end

  initial begin
    tracked_records = 0;
    tracked_losses  = 0;
  end

  assign slot_before = slot_valid_r && (ITEM_W'(slot_ahead_r) < ahead_r);
  assign queue_pos   = ahead_r - ITEM_W'(slot_before);
  assign queue_slot  = PTR_W'((ITEM_W'(queue_rd_ptr) + queue_pos) % ITEM_W'(DEPTH));

  // The intake pops only a presented head
  a_pop_presented :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_head_pop |-> o_head_valid);

  // Exactly one outcome per offered record, and none without one
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rec_valid ? (32'(accept) + 32'(o_drop) + 32'(o_lost) == 1) : !(accept || o_drop || o_lost));
  a_lost_stopped :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_lost |-> !i_running);
  a_queued_running :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) accept |-> i_running);
  a_drop_running :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_drop |-> i_running);
  a_drop_cause :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_drop |-> !queue_ready || (open_any && slot_valid_r));
  a_no_overtake :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) accept && open_any |-> o_loss_made);
  a_freeze_prompt :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_loss_made == (open_any && !slot_valid_r && !o_drop));

  // Drop accounting
  a_open_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) open_count == run_r);
  a_owed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      owed_r == open_count + (slot_valid_r ? slot_count : '0));
  a_slot_nonzero :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) slot_valid_r |-> slot_count != '0);
  a_loss_nonzero :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) pop_loss |-> head_count != '0);

  // Items and the head
  a_items :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      items_r == ITEM_W'(o_level) + ITEM_W'(slot_valid_r));
  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_head_valid == (items_r != '0));
  a_slot_ahead :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) slot_valid_r |-> slot_ahead_r <= o_level);
  a_empty :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_empty == (items_r == '0 && !open_any));

  // The followed item leaves at its place with its content
  a_track_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) track_r |-> ahead_r < items_r);
  a_track_slot :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      track_r && track_loss_r |->
      slot_valid_r && ITEM_W'(slot_ahead_r) == ahead_r && slot_count == track_count_r);
  a_track_queued :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      track_r && !track_loss_r |->
      (!slot_valid_r || ITEM_W'(slot_ahead_r) != ahead_r) && queue_pos < ITEM_W'(o_level) &&
      queue_entries[queue_slot] == track_rec_r);
  a_out_item :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      track_r && i_head_pop && ahead_r == '0 |->
      o_head_loss == track_loss_r &&
      (track_loss_r ? head_count == track_count_r : o_head == track_rec_r));

endmodule

bind lh_rec_dma_srcq lh_rec_dma_srcq_sva #(
    .DEPTH(DEPTH)
) u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_running    (i_running),
    .i_rec_valid  (i_rec_valid),
    .i_rec        (i_rec),
    .o_level      (o_level),
    .o_head_valid (o_head_valid),
    .o_head       (o_head),
    .o_head_loss  (o_head_loss),
    .i_head_pop   (i_head_pop),
    .o_lost       (o_lost),
    .o_drop       (o_drop),
    .o_loss_made  (o_loss_made),
    .o_empty      (o_empty),
    .accept       (accept),
    .queue_ready  (queue_ready),
    .open_any     (open_any),
    .open_count   (open_r.count),
    .slot_valid_r (slot_valid_r),
    .slot_ahead_r (slot_ahead_r),
    .slot_count   (slot_r.count),
    .queue_rd_ptr (u_queue.rd_ptr_r),
    .queue_entries(u_queue.entries_r)
);
