// Frame outcome counters of the PTP parser
module lh_ptp_parse_cnt
  import lh_pkg::*;
  import lh_parse_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_valid,
    input  outcome_e                             i_outcome,
    output logic     [     CNT_W-1:0]            o_frames,
    output logic     [N_OUTCOMES-1:0][CNT_W-1:0] o_counts
);

  logic [CNT_W-1:0] frames_r;
  logic [N_OUTCOMES-1:0][CNT_W-1:0] counts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r <= '0;
      counts_r <= '0;
    end else if (i_valid) begin
      frames_r <= frames_r + 1'b1;
      for (int index = 0; index < N_OUTCOMES; index++) begin
        if (i_outcome == outcome_e'(index)) begin
          counts_r[index] <= counts_r[index] + 1'b1;
        end
      end
    end
  end

  assign o_frames = frames_r;
  assign o_counts = counts_r;

`ifndef SYNTHESIS
  // Every outcome has a counter
  a_outcome_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_valid |-> int'(i_outcome) < N_OUTCOMES);
`endif

endmodule
