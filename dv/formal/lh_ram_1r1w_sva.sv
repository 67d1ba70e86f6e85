// Concurrent assertions of the lh_ram_1r1w proof, for simulation
module lh_ram_1r1w_sva #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 16,
    parameter int ADDR_W = 4
) (
    input logic              i_clk,
    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [ WIDTH-1:0] i_wr_data,
    input logic              i_rd_en,
    input logic [ADDR_W-1:0] i_rd_addr,
    input logic [ WIDTH-1:0] o_rd_data
);

  logic [15:0] lfsr_r;
  logic [ADDR_W-1:0] addr_r;
  logic written_r;
  logic [WIDTH-1:0] word_r;
  logic read_r;
  logic [WIDTH-1:0] read_word_r;
  logic read_any_r;
  logic started_r;
  int unsigned checked_count;

  initial begin
    lfsr_r        = 16'h5A5A;
    written_r     = 1'b0;
    started_r     = 1'b0;
    read_r        = 1'b0;
    checked_count = 0;
  end

  // Plain always, so that the initial values above are the only other writers
  always @(posedge i_clk) begin
    lfsr_r    <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
    started_r <= 1'b1;
    if (i_wr_en && (written_r ? i_wr_addr == addr_r : lfsr_r[0])) begin
      written_r <= 1'b1;
      addr_r    <= i_wr_addr;
      word_r    <= i_wr_data;
    end
    read_r      <= i_rd_en && written_r && i_rd_addr == addr_r;
    read_word_r <= word_r;
    read_any_r  <= i_rd_en;
    if (read_r) begin
      checked_count <= checked_count + 1;
    end
  end

  // A read returns the word as it was before this cycle's write
  a_read :
  assert property (@(posedge i_clk) read_r |-> o_rd_data == read_word_r);

  // The output holds between reads
  a_hold :
  assert property (@(posedge i_clk) started_r && !read_any_r |-> $stable(o_rd_data));

endmodule

bind lh_ram_1r1w lh_ram_1r1w_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_sva (
    .i_clk    (i_clk),
    .i_wr_en  (i_wr_en),
    .i_wr_addr(i_wr_addr),
    .i_wr_data(i_wr_data),
    .i_rd_en  (i_rd_en),
    .i_rd_addr(i_rd_addr),
    .o_rd_data(o_rd_data)
);
