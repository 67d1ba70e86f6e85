// Matcher unit testbench harness
`timescale 1ns / 1ps
module tb_lh_ab_match;

  import lh_pkg::*;

  localparam int FEED = 1;

  logic                                i_clk;
  logic                                i_rst_n;
  logic       [  $bits(tod_bus_t)-1:0] tod;
  logic       [  $bits(elapsed_t)-1:0] elapsed;
  logic                                flush;
  logic                                resync;
  logic                                scrub_en;
  logic       [                  31:0] age_out_ns;
  logic                                msg_valid;
  logic                                msg_ready;
  logic       [     $bits(smsg_t)-1:0] msg;
  logic                                rec_valid;
  logic       [             REC_W-1:0] rec;
  logic       [                   4:0] rec_level;
  logic                                smp_valid;
  logic       [ $bits(hist_smp_t)-1:0] smp;
  logic       [$bits(match_sts_t)-1:0] sts;
  logic       [                  31:0] accepted;
  match_cfg_t                          cfg;
  hist_smp_t                           smp_s;
  match_sts_t                          sts_s;

  // Clock
  initial begin
    i_clk = 1'b0;
  end
  always #1.5 i_clk = ~i_clk;

  always_comb begin
    cfg.flush      = flush;
    cfg.resync     = resync;
    cfg.scrub_en   = scrub_en;
    cfg.age_out_ns = age_out_ns;
  end

  lh_ab_match #(
      .FEED(FEED)
  ) dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tod      (tod_bus_t'(tod)),
      .i_elapsed  (elapsed_t'(elapsed)),
      .i_cfg      (cfg),
      .i_msg_valid(msg_valid),
      .o_msg_ready(msg_ready),
      .i_msg      (smsg_t'(msg)),
      .o_rec_valid(rec_valid),
      .o_rec      (rec),
      .i_rec_level(rec_level),
      .o_smp_valid(smp_valid),
      .o_smp      (smp_s),
      .o_sts      (sts_s)
  );

  assign smp = smp_s;
  assign sts = sts_s;

  // Handshakes seen at the port, for the test to compare with its own count
  initial begin
    accepted = '0;
  end

  always @(posedge i_clk) begin
    if (msg_valid && msg_ready) begin
      accepted <= accepted + 32'd1;
    end
  end

endmodule
