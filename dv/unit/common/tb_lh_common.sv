// Testbench harness for the common RTL
module tb_lh_common;
  import lh_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;

  localparam int FIFO_WIDTH = 16;
  localparam int FIFO_DEPTH = 5;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int FIFO4_WIDTH = 8;
  localparam int FIFO4_DEPTH = 4;
  localparam int ARB_N = 4;
  localparam int SYNC_W = 3;

  // RAM shapes: flops, and tiles of each macro
  localparam int RAM_FLOP_WIDTH = 40;
  localparam int RAM_FLOP_DEPTH = 64;
  localparam int RAM_32_WIDTH = 200;
  localparam int RAM_32_DEPTH = 32;
  localparam int RAM_64_WIDTH = 110;
  localparam int RAM_64_DEPTH = 64;
  localparam int RAM_DEEP_WIDTH = 128;
  localparam int RAM_DEEP_DEPTH = 4096;
  localparam int RAM_ODD_FLOP_WIDTH = 24;
  localparam int RAM_ODD_FLOP_DEPTH = 40;
  localparam int RAM_ODD_WIDTH = 100;
  localparam int RAM_ODD_DEPTH = 320;

  logic i_clk = 1'b0;
  logic i_rst_n;
  longint unsigned cycle = 0;

  always #1.5 i_clk = ~i_clk;

  // Cycle watchdog
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "WATCHDOG: %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Timestamp plus interval
  logic add_valid;
  logic [95:0] add_ts;
  logic [63:0] add_ival;
  logic add_out_valid;
  logic [95:0] add_out_ts;
  logic add_out_err;

  lh_ts_add u_ts_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(add_valid),
      .i_ts   (add_ts),
      .i_ival (add_ival),
      .o_valid(add_out_valid),
      .o_ts   (add_out_ts),
      .o_err  (add_out_err)
  );

  // Timestamp difference
  logic sub_valid;
  logic [95:0] sub_a;
  logic [95:0] sub_b;
  logic sub_out_valid;
  logic [63:0] sub_out_ival;
  logic sub_out_err;

  lh_ts_sub u_ts_sub (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sub_valid),
      .i_a    (sub_a),
      .i_b    (sub_b),
      .o_valid(sub_out_valid),
      .o_ival (sub_out_ival),
      .o_err  (sub_out_err)
  );

  // FIFO
  logic fifo_in_valid;
  logic fifo_in_ready;
  logic [FIFO_WIDTH-1:0] fifo_in_data;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [FIFO_WIDTH-1:0] fifo_out_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  lh_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_in_valid),
      .o_ready(fifo_in_ready),
      .i_data (fifo_in_data),
      .o_valid(fifo_out_valid),
      .i_ready(fifo_out_ready),
      .o_data (fifo_out_data),
      .o_count(fifo_count)
  );

  // FIFO of a power-of-two depth
  logic fifo4_in_valid;
  logic fifo4_in_ready;
  logic [FIFO4_WIDTH-1:0] fifo4_in_data;
  logic fifo4_out_valid;
  logic fifo4_out_ready;
  logic [FIFO4_WIDTH-1:0] fifo4_out_data;
  logic [$clog2(FIFO4_DEPTH + 1)-1:0] fifo4_count;

  lh_fifo #(
      .WIDTH(FIFO4_WIDTH),
      .DEPTH(FIFO4_DEPTH)
  ) u_fifo4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo4_in_valid),
      .o_ready(fifo4_in_ready),
      .i_data (fifo4_in_data),
      .o_valid(fifo4_out_valid),
      .i_ready(fifo4_out_ready),
      .o_data (fifo4_out_data),
      .o_count(fifo4_count)
  );

  // The same two shapes with the late-push write style
  logic fifo_late_in_valid;
  logic fifo_late_in_ready;
  logic [FIFO_WIDTH-1:0] fifo_late_in_data;
  logic fifo_late_out_valid;
  logic fifo_late_out_ready;
  logic [FIFO_WIDTH-1:0] fifo_late_out_data;
  logic [FIFO_COUNT_W-1:0] fifo_late_count;

  lh_fifo #(
      .WIDTH    (FIFO_WIDTH),
      .DEPTH    (FIFO_DEPTH),
      .LATE_PUSH(1'b1)
  ) u_fifo_late (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_late_in_valid),
      .o_ready(fifo_late_in_ready),
      .i_data (fifo_late_in_data),
      .o_valid(fifo_late_out_valid),
      .i_ready(fifo_late_out_ready),
      .o_data (fifo_late_out_data),
      .o_count(fifo_late_count)
  );

  logic fifo4_late_in_valid;
  logic fifo4_late_in_ready;
  logic [FIFO4_WIDTH-1:0] fifo4_late_in_data;
  logic fifo4_late_out_valid;
  logic fifo4_late_out_ready;
  logic [FIFO4_WIDTH-1:0] fifo4_late_out_data;
  logic [$clog2(FIFO4_DEPTH + 1)-1:0] fifo4_late_count;

  lh_fifo #(
      .WIDTH    (FIFO4_WIDTH),
      .DEPTH    (FIFO4_DEPTH),
      .LATE_PUSH(1'b1)
  ) u_fifo4_late (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo4_late_in_valid),
      .o_ready(fifo4_late_in_ready),
      .i_data (fifo4_late_in_data),
      .o_valid(fifo4_late_out_valid),
      .i_ready(fifo4_late_out_ready),
      .o_data (fifo4_late_out_data),
      .o_count(fifo4_late_count)
  );

  // RAMs
  logic ram_flop_wr_en;
  logic [$clog2(RAM_FLOP_DEPTH)-1:0] ram_flop_wr_addr;
  logic [RAM_FLOP_WIDTH-1:0] ram_flop_wr_data;
  logic ram_flop_rd_en;
  logic [$clog2(RAM_FLOP_DEPTH)-1:0] ram_flop_rd_addr;
  logic [RAM_FLOP_WIDTH-1:0] ram_flop_rd_data;

  lh_ram_1r1w #(
      .WIDTH(RAM_FLOP_WIDTH),
      .DEPTH(RAM_FLOP_DEPTH)
  ) u_ram_flop (
      .i_clk    (i_clk),
      .i_wr_en  (ram_flop_wr_en),
      .i_wr_addr(ram_flop_wr_addr),
      .i_wr_data(ram_flop_wr_data),
      .i_rd_en  (ram_flop_rd_en),
      .i_rd_addr(ram_flop_rd_addr),
      .o_rd_data(ram_flop_rd_data)
  );

  logic ram_32_wr_en;
  logic [$clog2(RAM_32_DEPTH)-1:0] ram_32_wr_addr;
  logic [RAM_32_WIDTH-1:0] ram_32_wr_data;
  logic ram_32_rd_en;
  logic [$clog2(RAM_32_DEPTH)-1:0] ram_32_rd_addr;
  logic [RAM_32_WIDTH-1:0] ram_32_rd_data;

  lh_ram_1r1w #(
      .WIDTH(RAM_32_WIDTH),
      .DEPTH(RAM_32_DEPTH)
  ) u_ram_32 (
      .i_clk    (i_clk),
      .i_wr_en  (ram_32_wr_en),
      .i_wr_addr(ram_32_wr_addr),
      .i_wr_data(ram_32_wr_data),
      .i_rd_en  (ram_32_rd_en),
      .i_rd_addr(ram_32_rd_addr),
      .o_rd_data(ram_32_rd_data)
  );

  logic ram_64_wr_en;
  logic [$clog2(RAM_64_DEPTH)-1:0] ram_64_wr_addr;
  logic [RAM_64_WIDTH-1:0] ram_64_wr_data;
  logic ram_64_rd_en;
  logic [$clog2(RAM_64_DEPTH)-1:0] ram_64_rd_addr;
  logic [RAM_64_WIDTH-1:0] ram_64_rd_data;

  lh_ram_1r1w #(
      .WIDTH(RAM_64_WIDTH),
      .DEPTH(RAM_64_DEPTH)
  ) u_ram_64 (
      .i_clk    (i_clk),
      .i_wr_en  (ram_64_wr_en),
      .i_wr_addr(ram_64_wr_addr),
      .i_wr_data(ram_64_wr_data),
      .i_rd_en  (ram_64_rd_en),
      .i_rd_addr(ram_64_rd_addr),
      .o_rd_data(ram_64_rd_data)
  );

  logic ram_deep_wr_en;
  logic [$clog2(RAM_DEEP_DEPTH)-1:0] ram_deep_wr_addr;
  logic [RAM_DEEP_WIDTH-1:0] ram_deep_wr_data;
  logic ram_deep_rd_en;
  logic [$clog2(RAM_DEEP_DEPTH)-1:0] ram_deep_rd_addr;
  logic [RAM_DEEP_WIDTH-1:0] ram_deep_rd_data;

  lh_ram_1r1w #(
      .WIDTH(RAM_DEEP_WIDTH),
      .DEPTH(RAM_DEEP_DEPTH)
  ) u_ram_deep (
      .i_clk    (i_clk),
      .i_wr_en  (ram_deep_wr_en),
      .i_wr_addr(ram_deep_wr_addr),
      .i_wr_data(ram_deep_wr_data),
      .i_rd_en  (ram_deep_rd_en),
      .i_rd_addr(ram_deep_rd_addr),
      .o_rd_data(ram_deep_rd_data)
  );

  logic ram_odd_flop_wr_en;
  logic [$clog2(RAM_ODD_FLOP_DEPTH)-1:0] ram_odd_flop_wr_addr;
  logic [RAM_ODD_FLOP_WIDTH-1:0] ram_odd_flop_wr_data;
  logic ram_odd_flop_rd_en;
  logic [$clog2(RAM_ODD_FLOP_DEPTH)-1:0] ram_odd_flop_rd_addr;
  logic [RAM_ODD_FLOP_WIDTH-1:0] ram_odd_flop_rd_data;

  lh_ram_1r1w #(
      .WIDTH(RAM_ODD_FLOP_WIDTH),
      .DEPTH(RAM_ODD_FLOP_DEPTH)
  ) u_ram_odd_flop (
      .i_clk    (i_clk),
      .i_wr_en  (ram_odd_flop_wr_en),
      .i_wr_addr(ram_odd_flop_wr_addr),
      .i_wr_data(ram_odd_flop_wr_data),
      .i_rd_en  (ram_odd_flop_rd_en),
      .i_rd_addr(ram_odd_flop_rd_addr),
      .o_rd_data(ram_odd_flop_rd_data)
  );

  logic ram_odd_wr_en;
  logic [$clog2(RAM_ODD_DEPTH)-1:0] ram_odd_wr_addr;
  logic [RAM_ODD_WIDTH-1:0] ram_odd_wr_data;
  logic ram_odd_rd_en;
  logic [$clog2(RAM_ODD_DEPTH)-1:0] ram_odd_rd_addr;
  logic [RAM_ODD_WIDTH-1:0] ram_odd_rd_data;

  lh_ram_1r1w #(
      .WIDTH(RAM_ODD_WIDTH),
      .DEPTH(RAM_ODD_DEPTH)
  ) u_ram_odd (
      .i_clk    (i_clk),
      .i_wr_en  (ram_odd_wr_en),
      .i_wr_addr(ram_odd_wr_addr),
      .i_wr_data(ram_odd_wr_data),
      .i_rd_en  (ram_odd_rd_en),
      .i_rd_addr(ram_odd_rd_addr),
      .o_rd_data(ram_odd_rd_data)
  );

  // Round-robin arbiter
  logic [ARB_N-1:0] arb_req;
  logic [ARB_N-1:0] arb_gnt;
  logic [$clog2(ARB_N)-1:0] arb_gnt_idx;
  logic arb_accept;

  lh_rr_arb #(
      .N(ARB_N)
  ) u_rr_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (arb_req),
      .o_gnt    (arb_gnt),
      .o_gnt_idx(arb_gnt_idx),
      .i_accept (arb_accept)
  );

  // Synchronizer
  logic [SYNC_W-1:0] sync_in;
  logic [SYNC_W-1:0] sync_out;

  lh_sync2 #(
      .WIDTH(SYNC_W),
      .RESET_VALUE(3'b101)
  ) u_sync2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(sync_in),
      .o_sync (sync_out)
  );

endmodule
