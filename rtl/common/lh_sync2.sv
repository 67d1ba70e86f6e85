// Two-flop synchronizer for asynchronous inputs
module lh_sync2 #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  // Each bit is synchronized on its own, so a multi-bit input must be gray coded or held stable
  // across the sampling edges by its source.
  logic [WIDTH-1:0] meta_r;
  logic [WIDTH-1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      meta_r <= i_async;
      sync_r <= meta_r;
    end
  end

  assign o_sync = sync_r;

`ifndef SYNTHESIS
  // Output is the input two edges late
  a_two_stage :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n, 2
  ) && $past(
      i_rst_n
  ) |-> o_sync == $past(
      i_async, 2
  ));
`endif

endmodule
