// Proof checker of lh_rr_arb: grant shape and the round-robin bound
module lh_rr_arb_fv #(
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

  logic started_r = 1'b0;
  logic checking;
  logic [IDX_W:0] masked_total;
  logic [IDX_W:0] last_grant;
  logic [N-1:0] thermometer;
  logic [N-1:0][PASS_W-1:0] passed_r;

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  assign checking = started_r && i_rst_n;

  // Accepted grants to others while a requester waits
  for (genvar index = 0; index < N; index++) begin : g_passed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[index] || (i_accept && o_gnt[index])) begin
        passed_r[index] <= '0;
      end else if (i_accept && (|o_gnt)) begin
        passed_r[index] <= passed_r[index] + 1'b1;
      end
    end
  end

  // The mask names the requesters above the last accepted grant, and an empty mask acts as after N - 1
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

  always_comb begin
    if (checking) begin
      // Grant shape
      a_onehot : assert ((o_gnt & (o_gnt - 1'b1)) == '0);
      a_requested : assert ((o_gnt & ~i_req) == '0);
      a_work : assert ((|i_req) == (|o_gnt));
      a_idx : assert (!(|o_gnt) || o_gnt[o_gnt_idx]);

      // Mask shape
      a_mask : assert (mask_r == thermometer);

    end
  end

  // A waiting requester sees at most N - 1 grants to others, and no more than its cyclic distance
  // from the last grant allows
  for (genvar index = 0; index < N; index++) begin : g_bound
    always_comb begin
      if (checking) begin
        a_bound : assert (int'(passed_r[index]) <= N - 1);
        a_bound_distance :
        assert (int'(passed_r[index]) + ((index - int'(last_grant) - 1 + N) % N) <= N - 1);
      end
    end
  end

  // The bound is reached
  always_comb begin
    if (checking) begin
      c_bound : cover (int'(passed_r[0]) == N - 1 && i_accept && o_gnt[0]);
    end
  end

endmodule

bind lh_rr_arb lh_rr_arb_fv #(
    .N(N)
) u_fv (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (i_req),
    .o_gnt    (o_gnt),
    .o_gnt_idx(o_gnt_idx),
    .i_accept (i_accept),
    .mask_r   (mask_r)
);
