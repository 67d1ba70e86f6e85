// Proof checker of lh_rec_dma_srcq: record outcomes, loss counts and order
module lh_rec_dma_srcq_fv #(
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

  logic started_r = 1'b0;
  logic checking;
  logic outcomes;
  logic pop_loss;
  logic [31:0] head_count;
  rec_loss_t head_as_loss;
  logic [ITEM_W-1:0] items_r;
  logic [31:0] run_r;
  logic [31:0] owed_r;

  // Free choices of the item to follow, left undriven for the prover to pick in every cycle
  logic pick;
  logic pick_loss;

  logic track_r;
  logic track_loss_r;
  logic done_r;
  rec_t track_rec_r;
  logic [31:0] track_count_r;
  logic [ITEM_W-1:0] ahead_r;
  logic slot_before;
  logic [ITEM_W-1:0] queue_pos;
  logic [PTR_W-1:0] queue_slot;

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

  // The intake pops only a presented head
  always_comb begin
    if (i_rst_n) begin
      assume (!i_head_pop || o_head_valid);
    end
  end

  assign pop_loss = i_head_pop && o_head_loss;
  assign head_as_loss = rec_loss_t'(o_head);
  assign head_count = head_as_loss.count;
  assign outcomes = accept || o_drop || o_lost;

  // Items held: records queued plus the frozen loss record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      items_r <= '0;
    end else begin
      items_r <= items_r + ITEM_W'(accept) + ITEM_W'(o_loss_made) - ITEM_W'(i_head_pop);
    end
  end

  // Drops since the interval last moved, and drops not yet carried out by a loss record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= '0;
      owed_r <= '0;
    end else begin
      if (o_loss_made) begin
        run_r <= '0;
      end else if (o_drop) begin
        run_r <= run_r + 1'b1;
      end
      owed_r <= owed_r + 32'(o_drop) - (pop_loss ? head_count : '0);
    end
  end

  // Followed item: a queued record, or a loss record when it is frozen
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
      done_r  <= 1'b0;
    end else if (!track_r && !done_r && pick && (o_loss_made && pick_loss)) begin
      track_r       <= 1'b1;
      track_loss_r  <= 1'b1;
      track_count_r <= run_r;
      ahead_r       <= items_r - ITEM_W'(i_head_pop);
    end else if (!track_r && !done_r && pick && accept && !(o_loss_made && pick_loss)) begin
      track_r      <= 1'b1;
      track_loss_r <= 1'b0;
      track_rec_r  <= i_rec;
      ahead_r      <= items_r - ITEM_W'(i_head_pop) + ITEM_W'(o_loss_made);
    end else if (track_r && i_head_pop) begin
      if (ahead_r == '0) begin
        track_r <= 1'b0;
        done_r  <= 1'b1;
      end else begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // Where a followed record sits in the queue
  assign slot_before = slot_valid_r && (ITEM_W'(slot_ahead_r) < ahead_r);
  assign queue_pos   = ahead_r - ITEM_W'(slot_before);
  assign queue_slot  = PTR_W'((ITEM_W'(queue_rd_ptr) + queue_pos) % ITEM_W'(DEPTH));

  always_comb begin
    if (checking) begin
      // Exactly one outcome per offered record, and none without one
      a_one_outcome :
      assert (i_rec_valid ? (32'(accept) + 32'(o_drop) + 32'(o_lost) == 1) : !outcomes);
      a_lost_stopped : assert (!o_lost || !i_running);
      a_queued_running : assert (!accept || i_running);
      a_drop_running : assert (!o_drop || i_running);
      a_drop_cause : assert (!o_drop || !queue_ready || (open_any && slot_valid_r));

      // A record never overtakes open drops: it is queued only behind their loss record
      a_no_overtake : assert (!(accept && open_any) || o_loss_made);

      // An open interval moves at the first cycle that allows it
      a_freeze_prompt : assert (o_loss_made == (open_any && !slot_valid_r && !o_drop));

      // Drop accounting
      a_open_count : assert (open_count == run_r);
      a_owed : assert (owed_r == open_count + (slot_valid_r ? slot_count : '0));
      a_slot_nonzero : assert (!slot_valid_r || slot_count != '0);
      if (pop_loss) begin
        a_loss_nonzero : assert (head_count != '0);
      end

      // Items and the head
      a_items : assert (items_r == ITEM_W'(o_level) + ITEM_W'(slot_valid_r));
      a_head_valid : assert (o_head_valid == (items_r != '0));
      a_slot_ahead : assert (!slot_valid_r || slot_ahead_r <= o_level);
      a_empty : assert (o_empty == (items_r == '0 && !open_any));

      // The followed item leaves at its place with its content
      if (track_r) begin
        a_track_held : assert (ahead_r < items_r);
        if (track_loss_r) begin
          a_track_slot : assert (slot_valid_r && ITEM_W'(slot_ahead_r) == ahead_r);
          a_track_count : assert (slot_count == track_count_r);
        end else begin
          a_track_not_slot : assert (!slot_valid_r || ITEM_W'(slot_ahead_r) != ahead_r);
          a_track_queued : assert (queue_pos < ITEM_W'(o_level));
          a_track_data : assert (queue_entries[queue_slot] == track_rec_r);
        end
        if (i_head_pop && ahead_r == '0) begin
          a_out_kind : assert (o_head_loss == track_loss_r);
          if (track_loss_r) begin
            a_out_count : assert (head_count == track_count_r);
          end else begin
            a_out_rec : assert (o_head == track_rec_r);
          end
        end
      end
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (checking) begin
      c_loss_out :
      cover (track_r && track_loss_r && i_head_pop && ahead_r == '0 && head_count > 32'd1);
      c_rec_behind_loss : cover (track_r && !track_loss_r && slot_before && i_head_pop);
      c_drop_slot_busy : cover (o_drop && queue_ready);
    end
  end

endmodule

bind lh_rec_dma_srcq lh_rec_dma_srcq_fv #(
    .DEPTH(DEPTH)
) u_fv (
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
