// Proof checker of lh_ram_1r1w: a read returns the last write, and the output holds
module lh_ram_1r1w_fv #(
    parameter int WIDTH      = 8,
    parameter int DEPTH      = 16,
    parameter int ADDR_W     = 4,
    parameter bit USE_FLOPS  = 1'b1,
    parameter int MACRO_KIND = 0,
    parameter int TILE_DEPTH = 32,
    parameter int TILE_WIDTH = 46,
    parameter int ROWS       = 1,
    parameter int COLS       = 1
) (
    input logic              i_clk,
    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [ WIDTH-1:0] i_wr_data,
    input logic              i_rd_en,
    input logic [ADDR_W-1:0] i_rd_addr,
    input logic [ WIDTH-1:0] o_rd_data
);

  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int PAD_W = COLS * TILE_WIDTH;

  logic started_r = 1'b0;

  // The followed address: a register with no load, so its value is free but fixed
  logic [ADDR_W-1:0] addr_r;

  logic written_r = 1'b0;
  logic [WIDTH-1:0] word_r;
  logic read_r;
  logic [WIDTH-1:0] read_word_r;
  logic read_any_r;
  logic [WIDTH-1:0] out_prev_r;
  logic [PAD_W-1:0] stored;
  logic [PAD_W-1:0] word_padded;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    addr_r    <= addr_r;
  end

  // Addresses inside the array
  always_comb begin
    assume (int'(addr_r) < DEPTH);
    assume (!i_wr_en || int'(i_wr_addr) < DEPTH);
    assume (!i_rd_en || int'(i_rd_addr) < DEPTH);
  end

  // Reference word, and what a read of it must return a cycle later
  always_ff @(posedge i_clk) begin
    if (i_wr_en && i_wr_addr == addr_r) begin
      written_r <= 1'b1;
      word_r    <= i_wr_data;
    end
    read_r      <= i_rd_en && i_rd_addr == addr_r && written_r;
    read_word_r <= word_r;
    read_any_r  <= i_rd_en;
    out_prev_r  <= o_rd_data;
  end

  assign word_padded = PAD_W'(word_r);

  // The stored copy of the followed word
  if (USE_FLOPS) begin : g_flops_view
    assign stored = PAD_W'(g_flops.words_r[addr_r]);
  end else begin : g_macro_view
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_word;
        if (MACRO_KIND == 0) begin : g_32x46
          assign tile_word = g_macros.g_row[row].g_col[col].g_32x46.u_macro.words[TILE_ADDR_W'(addr_r)];
        end else begin : g_64x64
          assign tile_word = g_macros.g_row[row].g_col[col].g_64x64.u_macro.words[TILE_ADDR_W'(addr_r)];
        end
        always_comb begin
          if (started_r && written_r && int'(addr_r) / TILE_DEPTH == row) begin
            a_tile_word : assert (tile_word == word_padded[col*TILE_WIDTH+:TILE_WIDTH]);
          end
        end
      end
    end
    assign stored = '0;
  end

  always_comb begin
    if (started_r) begin
      // A read returns the word as it was before this cycle's write
      if (read_r) begin
        a_read : assert (o_rd_data == read_word_r);
      end

      // The output holds between reads
      if (!read_any_r) begin
        a_hold : assert (o_rd_data == out_prev_r);
      end

      // The stored word is the reference word
      if (USE_FLOPS && written_r) begin
        a_word : assert (stored[WIDTH-1:0] == word_r);
      end
    end
  end

  // Reachability
  always_comb begin
    if (started_r) begin
      c_read_after_write : cover (read_r && read_any_r);
    end
  end

endmodule

bind lh_ram_1r1w lh_ram_1r1w_fv #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_W    (ADDR_W),
    .USE_FLOPS (USE_FLOPS),
    .MACRO_KIND(MACRO_KIND),
    .TILE_DEPTH(TILE_DEPTH),
    .TILE_WIDTH(TILE_WIDTH),
    .ROWS      (ROWS),
    .COLS      (COLS)
) u_fv (
    .i_clk    (i_clk),
    .i_wr_en  (i_wr_en),
    .i_wr_addr(i_wr_addr),
    .i_wr_data(i_wr_data),
    .i_rd_en  (i_rd_en),
    .i_rd_addr(i_rd_addr),
    .o_rd_data(o_rd_data)
);
