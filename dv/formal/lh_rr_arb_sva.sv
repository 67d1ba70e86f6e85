// Concurrent assertions of the lh_rr_arb proof, for simulation
module lh_rr_arb_sva #(
    parameter  int N     = 2,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [    N-1:0] i_req,
    input logic [    N-1:0] o_gnt,
    input logic [IDX_W-1:0] o_gnt_idx,
    input logic             i_accept,
    input logic [    N-1:0] mask_r
);

  localparam int PASS_W = $clog2(N + 1);

  logic [IDX_W:0] masked_total;
  logic [IDX_W:0] last_grant;
  logic [N-1:0] thermometer;
  logic [N-1:0][PASS_W-1:0] passed_r;
  int unsigned bound_hits;

  // Grants to a requester that waited the whole bound, for the testbench
  initial bound_hits = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && i_accept && (|o_gnt) && int'(passed_r[o_gnt_idx]) == N - 1) begin
      bound_hits <= bound_hits + 1;
    end
  end

  // Accepted grants to others while a requester waits
  for (genvar index = 0; index < N; index++) begin : g_passed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[index] || (i_accept && o_gnt[index])) begin
        passed_r[index] <= '0;
      end else if (i_accept && (|o_gnt)) begin
        passed_r[index] <= passed_r[index] + 1'b1;
      end
    end

    a_bound :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(passed_r[index]) <= N - 1);
    a_bound_distance :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
        int'(passed_r[index]) + ((index - int'(last_grant) - 1 + N) % N) <= N - 1);
  end

  // The mask names the requesters above the last accepted grant
  always_comb begin
    masked_total = '0;
    for (int index = 0; index < N; index++) begin
      masked_total = masked_total + (IDX_W + 1)'(mask_r[index]);
    end
    last_grant = (IDX_W + 1)'(N - 1) - masked_total;
    for (int index = 0; index < N; index++) begin
      thermometer[index] = (index > int'(last_grant));
    end
  end

  // Grant shape
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(o_gnt));
  a_requested :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (o_gnt & ~i_req) == '0);
  a_work :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (|i_req) |-> (|o_gnt));
  a_idx :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (|o_gnt) |-> o_gnt[o_gnt_idx]);
  a_mask :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) mask_r == thermometer);

endmodule

bind lh_rr_arb lh_rr_arb_sva #(
    .N(N)
) u_sva (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (i_req),
    .o_gnt    (o_gnt),
    .o_gnt_idx(o_gnt_idx),
    .i_accept (i_accept),
    .mask_r   (mask_r)
);
