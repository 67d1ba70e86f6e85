// Unit testbench of lh_hist: one unit at the full count width and one at a narrow width, on the same inputs
module tb_lh_hist;
  import lh_pkg::*;

  localparam int NARROW_CNT_W = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1.5 i_clk = ~i_clk;

  // Cycle watchdog
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "WATCHDOG: %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Shared inputs
  tod_bus_t  tod;
  hist_cfg_t cfg;
  logic      smp_valid;
  hist_smp_t smp;

  // Full width unit
  logic      wide_rec_valid;
  logic      wide_rec_ready;
  rec_t      wide_rec;
  hist_sts_t wide_sts;

  lh_hist #(
      .FEED(0)
  ) u_wide (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tod      (tod),
      .i_cfg      (cfg),
      .i_smp_valid(smp_valid),
      .i_smp      (smp),
      .o_rec_valid(wide_rec_valid),
      .i_rec_ready(wide_rec_ready),
      .o_rec      (wide_rec),
      .o_sts      (wide_sts)
  );

  // Narrow unit for saturation
  logic      narrow_rec_valid;
  logic      narrow_rec_ready;
  rec_t      narrow_rec;
  hist_sts_t narrow_sts;

  lh_hist #(
      .FEED (1),
      .CNT_W(NARROW_CNT_W)
  ) u_narrow (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tod      (tod),
      .i_cfg      (cfg),
      .i_smp_valid(smp_valid),
      .i_smp      (smp),
      .o_rec_valid(narrow_rec_valid),
      .i_rec_ready(narrow_rec_ready),
      .o_rec      (narrow_rec),
      .o_sts      (narrow_sts)
  );

endmodule
