// One-read one-write RAM wrapper.
// Arrays of up to 4,096 bits are built from flops. Larger ones are tiled from the PDK's 1R1W register
// file macros, taking whichever of the 32x46 and 64x64 macros gives the least total macro area.
// Reads have one cycle of latency and a read of the address being written returns the old word.
module lh_ram_1r1w #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = (WIDTH * DEPTH) <= FLOP_MAX_BITS;

  // Macro kinds and areas in 0.001 um^2. We never use the platform's 128x64 register file, because its
  // LEF view puts the M4 supply bars 0.024 um past the signal pins, under the 0.04 um end-to-end spacing
  // of M4, and the router cannot clear the violations this leaves at its pins.
  localparam int KIND_32X46 = 0;
  localparam int KIND_64X64 = 1;

  function automatic longint tiled_area(input int tile_depth, input int tile_width,
                                        input longint tile_area);
    longint rows;
    longint cols;
    rows = (longint'(DEPTH) + longint'(tile_depth) - 1) / longint'(tile_depth);
    cols = (longint'(WIDTH) + longint'(tile_width) - 1) / longint'(tile_width);
    return rows * cols * tile_area;
  endfunction

  localparam int MACRO_KIND = (tiled_area(32, 46, 82413) < tiled_area(64, 64, 229324)) ? KIND_32X46 :
      KIND_64X64;
  localparam int TILE_DEPTH = (MACRO_KIND == KIND_32X46) ? 32 : 64;
  localparam int TILE_WIDTH = (MACRO_KIND == KIND_32X46) ? 46 : 64;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * TILE_WIDTH;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] words_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        words_r[i_wr_addr] <= i_wr_data;
      end
    end

    logic [WIDTH-1:0] rd_word;

    // A depth that is not a power of two leaves addresses with no word, which read as zero
    if ((1 << ADDR_W) == DEPTH) begin : g_read_pow2
      assign rd_word = words_r[i_rd_addr];
    end else begin : g_read_mux
      always_comb begin
        rd_word = '0;
        for (int word = 0; word < DEPTH; word++) begin
          if (i_rd_addr == ADDR_W'(word)) begin
            rd_word = words_r[word];
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= rd_word;
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macros

    logic [ROWS-1:0][PAD_W-1:0] row_data;
    logic [PAD_W-1:0] wr_data_padded;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [TILE_ADDR_W-1:0] rd_tile_addr;

    assign wr_data_padded = PAD_W'(i_wr_data);

    // Address split into row and word within the tile, and the row of the last read
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] rd_row_r;

      assign wr_row = ROW_W'(i_wr_addr >> TILE_ADDR_W);
      assign rd_row = ROW_W'(i_rd_addr >> TILE_ADDR_W);

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      if ((1 << ROW_W) == ROWS) begin : g_out_pow2
        assign o_rd_data = row_data[rd_row_r][WIDTH-1:0];
      end else begin : g_out_mux
        always_comb begin
          o_rd_data = '0;
          for (int row = 0; row < ROWS; row++) begin
            if (rd_row_r == ROW_W'(row)) begin
              o_rd_data = row_data[row][WIDTH-1:0];
            end
          end
        end
      end
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
      assign o_rd_data = row_data[0][WIDTH-1:0];
    end
    assign wr_tile_addr = TILE_ADDR_W'(i_wr_addr);
    assign rd_tile_addr = TILE_ADDR_W'(i_rd_addr);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = i_wr_en && (wr_row == ROW_W'(row));
      assign row_rd_en = i_rd_en && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wr_data;
        logic [TILE_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_data[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rd_data;

        if (MACRO_KIND == KIND_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(tile_rd_data)
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(tile_rd_data)
          );
        end
      end
    end

  end

`ifndef SYNTHESIS
  // Addresses inside the array
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH));
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH));
`endif

endmodule
