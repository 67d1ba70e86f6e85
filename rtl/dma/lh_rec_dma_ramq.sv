// Main record FIFO: a 1R1W RAM with a three-entry prefetch buffer in front of the reader.
// The buffer is refilled whenever it and the read in flight leave room, so a reader that pops every
// cycle gets one entry per cycle once the RAM holds data.
module lh_rec_dma_ramq #(
    parameter  int WIDTH   = 259,
    parameter  int DEPTH   = 64,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PREFETCH = 3;
  localparam int PF_COUNT_W = $clog2(PREFETCH + 1);

  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] total_r;
  logic inflight_r;
  logic rd_en;
  logic pop;
  logic [WIDTH-1:0] rd_data;
  logic pf_ready;
  logic [PF_COUNT_W-1:0] pf_count;

  assign pop   = o_valid && i_ready;

  // Prefetch request
  assign rd_en = (ram_count_r != '0) && ((int'(pf_count) + int'(inflight_r)) < PREFETCH);

  lh_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data)
  );

  lh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(inflight_r),
      .o_ready(pf_ready),
      .i_data (rd_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(pf_count)
  );

  // Pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      ram_count_r <= '0;
      total_r     <= '0;
      inflight_r  <= 1'b0;
    end else begin
      inflight_r <= rd_en;
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + COUNT_W'(i_push) - COUNT_W'(rd_en);
      total_r <= total_r + COUNT_W'(i_push) - COUNT_W'(pop);
    end
  end

  assign o_count = total_r;

`ifndef SYNTHESIS
  // Power-of-two depth keeps the pointers wrapping naturally
  initial begin
    assert ((1 << ADDR_W) == DEPTH)
    else $error("lh_rec_dma_ramq DEPTH must be a power of two");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_push |-> (total_r < COUNT_W'(DEPTH)));
  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) inflight_r |-> pf_ready);
  a_total :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      int'(total_r) == int'(ram_count_r) + int'(inflight_r) + int'(pf_count));
`endif

endmodule
