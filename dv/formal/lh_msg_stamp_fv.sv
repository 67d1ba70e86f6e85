// Proof checker of lh_msg_stamp: one stamp per accepted event, a fixed latency after acceptance
module lh_msg_stamp_fv (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_evt_valid,
    input logic                  o_evt_ready,
    input lh_pkg::evt_t          i_evt,
    input logic                  o_stamp_valid,
    input lh_pkg::stamp_t        o_stamp
);

  import lh_pkg::*;

  localparam int LATENCY = STAMP_LATENCY;

  logic started_r = 1'b0;
  logic checking;
  logic accept;

  // Events accepted in the last LATENCY cycles, newest first
  logic [LATENCY-1:0] sent_r;
  logic [LATENCY-1:0][TAG_W-1:0] sent_tag_r;
  logic [LATENCY-1:0][SEQ_W-1:0] sent_seq_r;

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
  assign accept   = i_evt_valid && o_evt_ready;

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

  always_comb begin
    if (started_r) begin
      // Nothing is accepted in reset
      a_ready_reset : assert (i_rst_n || !o_evt_ready);
    end

    if (checking) begin
      // A stamp leaves exactly when an event was accepted LATENCY cycles before, and it is that event's
      a_stamp_when : assert (o_stamp_valid == sent_r[LATENCY-1]);
      if (o_stamp_valid) begin
        a_stamp_tag : assert (o_stamp.tag == sent_tag_r[LATENCY-1]);
        a_stamp_seq : assert (o_stamp.seq == sent_seq_r[LATENCY-1]);
      end
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (checking) begin
      c_stamp : cover (o_stamp_valid);
      c_back_to_back : cover (o_stamp_valid && (&sent_r) && accept);
    end
    if (started_r) begin
      c_reset_in_flight : cover (!i_rst_n && (sent_r != '0));
    end
  end

endmodule

bind lh_msg_stamp lh_msg_stamp_fv u_fv (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_evt_valid  (i_evt_valid),
    .o_evt_ready  (o_evt_ready),
    .i_evt        (i_evt),
    .o_stamp_valid(o_stamp_valid),
    .o_stamp      (o_stamp)
);
