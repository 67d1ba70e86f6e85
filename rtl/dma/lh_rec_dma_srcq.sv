// Matcher record queue with drop accounting and its loss record.
// Records that find the queue full are dropped into an open loss interval (count, first and last drop
// time). Once the drops stop, the interval is frozen into a loss slot that remembers how many queued
// records are ahead of it, so the loss record reaches the head after those and before any later record.
module lh_rec_dma_srcq #(
    parameter  logic [3:0] SOURCE  = 4'd0,
    parameter  int         DEPTH   = 16,
    localparam int         LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  lh_pkg::ts_t                i_time,
    input  logic         [        3:0] i_epoch,
    input  logic                       i_running,
    input  logic                       i_rec_valid,
    input  lh_pkg::rec_t               i_rec,
    output logic         [LEVEL_W-1:0] o_level,
    output logic                       o_head_valid,
    output lh_pkg::rec_t               o_head,
    output logic                       o_head_loss,
    input  logic                       i_head_pop,
    output logic                       o_lost,
    output logic                       o_drop,
    output logic                       o_loss_made,
    output logic                       o_empty
);

  import lh_pkg::*;

  localparam int COUNT_W = 32;

  // Loss interval
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    ts_t                first_time;
    ts_t                last_time;
    logic [3:0]         last_epoch;
  } loss_t;

  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  logic queue_push;
  rec_t queue_data;
  logic [LEVEL_W-1:0] queue_count;

  loss_t open_r;
  loss_t slot_r;
  logic slot_valid_r;
  logic [LEVEL_W-1:0] slot_ahead_r;
  logic [LEVEL_W-1:0] ahead_after_pop;

  logic open_any;
  logic accept;
  logic drop;
  logic lost;
  logic freeze;
  logic slot_at_head;
  logic slot_pop;
  rec_loss_t loss_rec;

  // Intake decision
  assign open_any = (open_r.count != '0);
  assign accept = i_running && i_rec_valid && queue_ready && (!open_any || !slot_valid_r);
  assign drop = i_running && i_rec_valid && !accept;
  assign lost = !i_running && i_rec_valid;
  assign freeze = open_any && !slot_valid_r && !drop;
  assign queue_push = accept;

  lh_fifo #(
      .WIDTH(REC_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_push),
      .o_ready(queue_ready),
      .i_data (i_rec),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_data),
      .o_count(queue_count)
  );

  // Head selection
  assign slot_at_head = slot_valid_r && (slot_ahead_r == '0);
  assign slot_pop = i_head_pop && slot_at_head;
  assign queue_pop = i_head_pop && !slot_at_head;
  assign ahead_after_pop = queue_count - LEVEL_W'(queue_pop);

  always_comb begin
    loss_rec = '0;
    loss_rec.hdr.rtype = REC_LOSS;
    loss_rec.hdr.source = SOURCE;
    loss_rec.hdr.epoch = slot_r.last_epoch;
    loss_rec.count = slot_r.count;
    loss_rec.first_drop = ts_to_rec(slot_r.first_time);
    loss_rec.last_drop = ts_to_rec(slot_r.last_time);
  end

  assign o_head_valid = slot_at_head || queue_valid;
  assign o_head = slot_at_head ? rec_t'(loss_rec) : queue_data;
  assign o_head_loss = slot_at_head;
  assign o_level = queue_count;
  assign o_lost = lost;
  assign o_drop = drop;
  assign o_loss_made = freeze;
  assign o_empty = !queue_valid && !slot_valid_r && !open_any;

  // Open interval
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r.count <= '0;
    end else if (drop) begin
      open_r.count <= open_r.count + 1'b1;
    end else if (freeze) begin
      open_r.count <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drop) begin
      if (!open_any) begin
        open_r.first_time <= i_time;
      end
      open_r.last_time  <= i_time;
      open_r.last_epoch <= i_epoch;
    end
  end

  // Loss slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= 1'b0;
      slot_ahead_r <= '0;
    end else if (freeze) begin
      slot_valid_r <= 1'b1;
      slot_ahead_r <= ahead_after_pop;
    end else begin
      if (slot_pop) begin
        slot_valid_r <= 1'b0;
      end
      if (queue_pop && slot_valid_r && (slot_ahead_r != '0)) begin
        slot_ahead_r <= slot_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (freeze) begin
      slot_r <= open_r;
    end
  end

`ifndef SYNTHESIS
  // The slot never counts more records ahead than are queued
  a_ahead_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      slot_valid_r |-> (slot_ahead_r <= queue_count));

  // A frozen interval is never empty
  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) slot_valid_r |-> (slot_r.count != '0));

  // Pop only a presented head
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_head_pop |-> o_head_valid);

  // One outcome per offered record
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_rec_valid |-> $onehot(
      {accept, drop, lost}
  ));

  // A held head does not change
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_head_valid && !i_head_pop |=> o_head_valid && $stable(
      o_head
  ));
`endif

endmodule
