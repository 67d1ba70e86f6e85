// Proof checker of lh_fifo: occupancy, and order by a followed entry
module lh_fifo_fv #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_valid,
    input logic               o_ready,
    input logic [  WIDTH-1:0] i_data,
    input logic               o_valid,
    input logic               i_ready,
    input logic [  WIDTH-1:0] o_data,
    input logic [COUNT_W-1:0] o_count,
    input logic [  PTR_W-1:0] wr_ptr_r,
    input logic [  PTR_W-1:0] rd_ptr_r,
    input logic [  WIDTH-1:0] entries_r[DEPTH]
);

  localparam int OCC_W = COUNT_W + 1;

  logic started_r = 1'b0;
  logic checking;
  logic push;
  logic pop;
  logic [OCC_W-1:0] occ_r;

  // Free choice of the entry to follow, left undriven for the prover to pick in every cycle
  logic pick;

  logic track_r;
  logic done_r;
  logic [WIDTH-1:0] track_data_r;
  logic [OCC_W-1:0] ahead_r;
  logic [PTR_W-1:0] track_slot;

  logic held_r;
  logic [WIDTH-1:0] held_data_r;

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
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // Pushes minus pops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_r + OCC_W'(push) - OCC_W'(pop);
    end
  end

  // Followed entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
      done_r  <= 1'b0;
    end else if (!track_r && !done_r && push && pick) begin
      track_r      <= 1'b1;
      track_data_r <= i_data;
      ahead_r      <= occ_r - OCC_W'(pop);
    end else if (track_r && pop) begin
      if (ahead_r == '0) begin
        track_r <= 1'b0;
        done_r  <= 1'b1;
      end else begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // Slot of the followed entry, counted from the read pointer
  always_comb begin
    track_slot = PTR_W'((OCC_W'(rd_ptr_r) + ahead_r) % OCC_W'(DEPTH));
  end

  // Held head
  always_ff @(posedge i_clk) begin
    held_r      <= i_rst_n && o_valid && !i_ready;
    held_data_r <= o_data;
  end

  always_comb begin
    if (checking) begin
      // Count and handshakes agree with pushes minus pops
      a_count : assert (OCC_W'(o_count) == occ_r);
      a_bound : assert (occ_r <= OCC_W'(DEPTH));
      a_ready : assert (o_ready == (occ_r < OCC_W'(DEPTH)));
      a_valid : assert (o_valid == (occ_r != '0));

      // Pointers agree with the count
      a_ptr_range : assert ((int'(wr_ptr_r) < DEPTH) && (int'(rd_ptr_r) < DEPTH));
      a_ptr_count : assert (PTR_W'((OCC_W'(rd_ptr_r) + occ_r) % OCC_W'(DEPTH)) == wr_ptr_r);

      // The followed entry is held, in order, with its data
      if (track_r) begin
        a_track_held : assert (ahead_r < occ_r);
        a_track_data : assert (entries_r[track_slot] == track_data_r);
        if (pop && ahead_r == '0) begin
          a_track_out : assert (o_data == track_data_r);
        end
      end

      // A held head does not change
      if (held_r) begin
        a_held_stable : assert (o_valid && o_data == held_data_r);
      end
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (checking) begin
      c_full_back : cover (track_r && ahead_r == OCC_W'(DEPTH - 1));
      c_out_of_full : cover (track_r && pop && ahead_r == '0 && occ_r == OCC_W'(DEPTH));
      c_push_pop_full : cover (push && pop && occ_r == OCC_W'(DEPTH - 1));
    end
  end

endmodule

bind lh_fifo lh_fifo_fv #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fv (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_valid),
    .o_ready (o_ready),
    .i_data  (i_data),
    .o_valid (o_valid),
    .i_ready (i_ready),
    .o_data  (o_data),
    .o_count (o_count),
    .wr_ptr_r(wr_ptr_r),
    .rd_ptr_r (rd_ptr_r),
    .entries_r(entries_r)
);
