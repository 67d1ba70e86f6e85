// Followed entry of a FIFO checker, for simulation
module lh_follow_sva #(
    parameter int          WIDTH = 8,
    parameter int          OCC_W = 4,
    parameter logic [15:0] SEED  = 16'hACE1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic             i_pop,
    input  logic [WIDTH-1:0] i_data,
    input  logic [OCC_W-1:0] i_occ,
    output logic             o_track,
    output logic [WIDTH-1:0] o_track_data,
    output logic [OCC_W-1:0] o_ahead,
    output int unsigned      o_tracked_count
);

  logic [15:0] lfsr_r;

  // Picked by an LFSR and picked again once it leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r  <= SEED;
      o_track <= 1'b0;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
      if (!o_track && i_push && lfsr_r[0]) begin
        o_track      <= 1'b1;
        o_track_data <= i_data;
        o_ahead      <= i_occ - OCC_W'(i_pop);
      end else if (o_track && i_pop) begin
        if (o_ahead == '0) begin
          o_track <= 1'b0;
        end else begin
          o_ahead <= o_ahead - 1'b1;
        end
      end
    end
  end

  // Followed entries seen leaving, for the testbench
  initial o_tracked_count = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && o_track && i_pop && o_ahead == '0) begin
      o_tracked_count <= o_tracked_count + 1;
    end
  end

endmodule
