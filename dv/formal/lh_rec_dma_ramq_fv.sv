// Proof checker of lh_rec_dma_ramq: count, valid and order by a followed entry, with the flop RAM
module lh_rec_dma_ramq_fv #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int ADDR_W  = $clog2(DEPTH)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_push,
    input logic [  WIDTH-1:0] i_data,
    input logic [COUNT_W-1:0] o_count,
    input logic               o_valid,
    input logic               i_ready,
    input logic [  WIDTH-1:0] o_data,
    input logic [ ADDR_W-1:0] wr_ptr_r,
    input logic [ ADDR_W-1:0] rd_ptr_r,
    input logic [COUNT_W-1:0] ram_count_r,
    input logic               inflight_r,
    input logic [        1:0] pf_count,
    input logic [        1:0] pf_rd_ptr,
    input logic [        1:0] pf_wr_ptr,
    input logic [  WIDTH-1:0] pf_entries[3],
    input logic [  WIDTH-1:0] ram_words[DEPTH],
    input logic [  WIDTH-1:0] ram_rd_data
);

  localparam int OCC_W = COUNT_W + 1;
  localparam int PREFETCH = 3;

  logic started_r = 1'b0;
  logic checking;
  logic pop;
  logic [OCC_W-1:0] occ_r;
  logic [OCC_W-1:0] near;

  // Free choice of the entry to follow, left undriven for the prover to pick in every cycle
  logic pick;

  logic track_r;
  logic done_r;
  logic [WIDTH-1:0] track_data_r;
  logic [OCC_W-1:0] ahead_r;
  logic [OCC_W-1:0] ram_pos;
  logic [ADDR_W-1:0] ram_slot;
  logic [1:0] pf_slot;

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
  assign pop = o_valid && i_ready;

  // Pushed only below DEPTH, as the intake gives
  always_comb begin
    if (checking) begin
      assume (!i_push || occ_r < OCC_W'(DEPTH));
    end
  end

  // Pushes minus pops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_r + OCC_W'(i_push) - OCC_W'(pop);
    end
  end

  // Followed entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
      done_r  <= 1'b0;
    end else if (!track_r && !done_r && i_push && pick) begin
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

  // Where the followed entry sits: the prefetch buffer holds the oldest entries, then the word in
  // flight from the RAM, then the RAM from its read pointer on
  assign near = OCC_W'(pf_count) + OCC_W'(inflight_r);
  assign ram_pos = ahead_r - near;
  assign ram_slot = ADDR_W'((OCC_W'(rd_ptr_r) + ram_pos) % OCC_W'(DEPTH));
  assign pf_slot = 2'((3'(pf_rd_ptr) + 3'(ahead_r)) % 3'(PREFETCH));

  always_comb begin
    if (checking) begin
      // Count and head agree with pushes minus pops
      a_count : assert (OCC_W'(o_count) == occ_r);
      a_bound : assert (occ_r <= OCC_W'(DEPTH));
      a_valid : assert (!o_valid || occ_r != '0);
      a_valid_buffer : assert (o_valid == (pf_count != '0));

      // Storage agrees with the count
      a_split : assert (occ_r == OCC_W'(ram_count_r) + near);
      a_prefetch_room : assert (near <= OCC_W'(PREFETCH));
      a_ram_count : assert (ram_count_r <= COUNT_W'(DEPTH));
      a_ram_ptr :
      assert (ADDR_W'((OCC_W'(rd_ptr_r) + OCC_W'(ram_count_r)) % OCC_W'(DEPTH)) == wr_ptr_r);
      a_pf_ptr : assert (pf_rd_ptr < 2'(PREFETCH) && pf_wr_ptr < 2'(PREFETCH));
      a_pf_count : assert (2'((3'(pf_rd_ptr) + 3'(pf_count)) % 3'(PREFETCH)) == pf_wr_ptr);

      // The followed entry is held once, in order, with its data
      if (track_r) begin
        a_track_held : assert (ahead_r < occ_r);
        if (ahead_r < OCC_W'(pf_count)) begin
          a_track_buffer : assert (pf_entries[pf_slot] == track_data_r);
        end else if (ahead_r < near) begin
          a_track_read : assert (ram_rd_data == track_data_r);
        end else begin
          a_track_ram : assert (ram_words[ram_slot] == track_data_r);
        end
        if (pop && ahead_r == '0) begin
          a_track_out : assert (o_data == track_data_r);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (checking) begin
      c_full : cover (occ_r == OCC_W'(DEPTH) && track_r && ahead_r == OCC_W'(DEPTH - 1));
      c_out_of_full : cover (track_r && pop && ahead_r == '0 && occ_r == OCC_W'(DEPTH));
      c_read_out : cover (track_r && inflight_r && ahead_r == OCC_W'(pf_count) && pf_count == 2'd2);
      c_streaming : cover (pop && i_push && inflight_r && pf_count == 2'd1 && ram_count_r == '0);
    end
  end

endmodule

bind lh_rec_dma_ramq lh_rec_dma_ramq_fv #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fv (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_push     (i_push),
    .i_data     (i_data),
    .o_count    (o_count),
    .o_valid    (o_valid),
    .i_ready    (i_ready),
    .o_data     (o_data),
    .wr_ptr_r   (wr_ptr_r),
    .rd_ptr_r   (rd_ptr_r),
    .ram_count_r(ram_count_r),
    .inflight_r (inflight_r),
    .pf_count   (pf_count),
    .pf_rd_ptr  (u_prefetch.rd_ptr_r),
    .pf_wr_ptr  (u_prefetch.wr_ptr_r),
    .pf_entries (u_prefetch.entries_r),
    .ram_words  (u_ram.g_flops.words_r),
    .ram_rd_data(u_ram.g_flops.rd_data_r)
);
