// Unsigned a < b from byte-wide compares, so the result settles in a few gate levels
//
// A plain wide compare is built as one borrow chain, which is too slow where its result selects a wide
// register. Here each chunk compares on its own and a short priority chain combines them, top chunk first.
module lh_tod_less #(
    parameter int WIDTH   = 32,
    parameter int CHUNK_W = 8
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    output logic             o_less
);

  localparam int CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;
  localparam int PAD_W = CHUNKS * CHUNK_W;

  logic [ PAD_W-1:0] a_wide;
  logic [ PAD_W-1:0] b_wide;
  logic [CHUNKS-1:0] chunk_less;
  logic [CHUNKS-1:0] chunk_equal;

  assign a_wide = PAD_W'(i_a);
  assign b_wide = PAD_W'(i_b);

  // Per-chunk compares
  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    assign chunk_less[chunk]  = a_wide[chunk*CHUNK_W+:CHUNK_W] < b_wide[chunk*CHUNK_W+:CHUNK_W];
    assign chunk_equal[chunk] = a_wide[chunk*CHUNK_W+:CHUNK_W] == b_wide[chunk*CHUNK_W+:CHUNK_W];
  end

  // Highest differing chunk decides
  always_comb begin
    o_less = 1'b0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      o_less = chunk_less[chunk] || (chunk_equal[chunk] && o_less);
    end
  end

endmodule
