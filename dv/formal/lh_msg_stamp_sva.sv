// Concurrent assertions of the lh_msg_stamp proof, for simulation
module lh_msg_stamp_sva (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_evt_valid,
    input logic           o_evt_ready,
    input lh_pkg::evt_t   i_evt,
    input logic           o_stamp_valid,
    input lh_pkg::stamp_t o_stamp
);

  import lh_pkg::*;

  localparam int LATENCY = STAMP_LATENCY;

  logic accept;
  logic [LATENCY-1:0] sent_r;
  logic [LATENCY-1:0][TAG_W-1:0] sent_tag_r;
  logic [LATENCY-1:0][SEQ_W-1:0] sent_seq_r;
  int unsigned stamp_count;

  assign accept = i_evt_valid && o_evt_ready;

  // Accepted events, dropped by reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
    end else begin
      sent_r <= {sent_r[LATENCY-2:0], accept};
    end
    sent_tag_r <= {sent_tag_r[LATENCY-2:0], i_evt.tag};
    sent_seq_r <= {sent_seq_r[LATENCY-2:0], i_evt.seq};
  end

  // Stamps seen, for the testbench
  initial stamp_count = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && o_stamp_valid && sent_r[LATENCY-1]) begin
      stamp_count <= stamp_count + 1;
    end
  end

  // Nothing is accepted in reset
  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_evt_ready);

  // A stamp leaves exactly when an event was accepted LATENCY cycles before, and it is that event's
  a_stamp_when :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_stamp_valid == sent_r[LATENCY-1]);
  a_stamp_tag :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_stamp_valid |-> o_stamp.tag == sent_tag_r[LATENCY-1]);
  a_stamp_seq :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_stamp_valid |-> o_stamp.seq == sent_seq_r[LATENCY-1]);

endmodule

bind lh_msg_stamp lh_msg_stamp_sva u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_evt_valid  (i_evt_valid),
    .o_evt_ready  (o_evt_ready),
    .i_evt        (i_evt),
    .o_stamp_valid(o_stamp_valid),
    .o_stamp      (o_stamp)
);
