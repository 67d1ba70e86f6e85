// Round-robin arbiter.
// The grant is combinational from the requests and a mask of the requesters that rank above the last
// accepted grant. Masked requesters win first, and with none of them asking the lowest index wins.
module lh_rr_arb #(
    parameter int N = 2,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    output logic [    N-1:0] o_gnt,
    output logic [IDX_W-1:0] o_gnt_idx,
    input  logic             i_accept
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] above_gnt;
  logic [IDX_W-1:0] masked_idx;
  logic [IDX_W-1:0] plain_idx;
  logic masked_any;

  assign masked_req = i_req & mask_r;
  assign masked_any = |masked_req;

  // Lowest requester, masked and unmasked
  always_comb begin
    masked_idx = '0;
    plain_idx  = '0;
    for (int index = N - 1; index >= 0; index--) begin
      if (masked_req[index]) begin
        masked_idx = IDX_W'(index);
      end
      if (i_req[index]) begin
        plain_idx = IDX_W'(index);
      end
    end
  end

  // Grant
  always_comb begin
    o_gnt_idx = masked_any ? masked_idx : plain_idx;
    o_gnt = '0;
    if (|i_req) begin
      o_gnt[o_gnt_idx] = 1'b1;
    end
  end

  // Requesters strictly above the grant
  always_comb begin
    for (int index = 0; index < N; index++) begin
      above_gnt[index] = (index > int'(o_gnt_idx));
    end
  end

  // Priority pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (i_accept && (|i_req)) begin
      mask_r <= above_gnt;
    end
  end

`ifndef SYNTHESIS
  // Grant shape
  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(o_gnt));
  a_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (o_gnt & ~i_req) == '0);
  a_gnt_when_req :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (|i_req) |-> (|o_gnt));
  a_gnt_idx :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (|o_gnt) |-> o_gnt[o_gnt_idx]);
`endif

endmodule
