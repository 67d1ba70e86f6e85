// Pipelined ones' complement sum of 16-bit words, as the IP and UDP checksums use it.
// Pairs of words are added in a registered tree, one level per cycle, and two more stages fold the carries
// back in. The result is the folded sum, not yet complemented, LATENCY cycles after the words. A term may be
// wider than 16 bits when it is itself a plain sum of words, whose carries the folds take in as well.
module lh_ts_tx_csum #(
    parameter int N_TERMS = 8,
    parameter int TERM_W  = 16
) (
    input  logic                           i_clk,
    input  logic [N_TERMS-1:0][TERM_W-1:0] i_words,
    output logic [       15:0]             o_sum
);

  localparam int WORD_W = 16;
  localparam int LEVELS = $clog2(N_TERMS);
  localparam int SUM_W = TERM_W + LEVELS;
  localparam int PAD_TERMS = 1 << LEVELS;
  localparam int CARRY_W = SUM_W - WORD_W;
  localparam int LATENCY = LEVELS + 2;

  logic [PAD_TERMS-1:0][SUM_W-1:0] words;
  logic [SUM_W-1:0] tree_r[1:LEVELS][PAD_TERMS/2];
  logic [WORD_W:0] fold_r;
  logic [WORD_W-1:0] sum_r;

  // Zero words pad the tree to a power of two, and synthesis removes their adders
  always_comb begin
    words = '0;
    for (int term = 0; term < N_TERMS; term++) begin
      words[term] = SUM_W'(i_words[term]);
    end
  end

  // Adder tree
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    for (genvar term = 0; term < (PAD_TERMS >> level); term++) begin : g_term
      if (level == 1) begin : g_leaf
        always_ff @(posedge i_clk) begin
          tree_r[level][term] <= words[2*term] + words[2*term+1];
        end
      end else begin : g_node
        always_ff @(posedge i_clk) begin
          tree_r[level][term] <= tree_r[level-1][2*term] + tree_r[level-1][2*term+1];
        end
      end
    end
  end

  // End-around carry, twice. After the first fold a carry out leaves less than 2^CARRY_W in the low word, so
  // the second fold cannot carry again.
  always_ff @(posedge i_clk) begin
    fold_r <= (WORD_W + 1)'(tree_r[LEVELS][0][WORD_W-1:0]) +
        (WORD_W + 1)'(tree_r[LEVELS][0][SUM_W-1-:CARRY_W]);
    sum_r <= fold_r[WORD_W-1:0] + WORD_W'(fold_r[WORD_W]);
  end

  assign o_sum = sum_r;

`ifndef SYNTHESIS
  if (LATENCY < 3 || N_TERMS < 2 || TERM_W < WORD_W) begin : g_bad_size
    $error("lh_ts_tx_csum needs at least two words of 16 bits or more");
  end

  // Two folds leave no carry only while the carry bits fit in one word
  if (CARRY_W > WORD_W) begin : g_bad_fold
    $error("lh_ts_tx_csum has too many words for two end-around folds");
  end
`endif

endmodule
