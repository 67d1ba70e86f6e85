// Age-out cutoff: the bus time less the age-out time, in whole ns with seconds cut to 8 bits.
// The age-out register is split into whole seconds and a remainder by compares against constant
// multiples of 10^9, so no divide is needed. A stamp older than the cutoff has aged out.
module lh_match_cutoff
  import lh_pkg::*;
  import lh_match_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic    [ 7:0] i_sec_lo,
    input  logic    [31:0] i_ns,
    input  logic    [31:0] i_age_out_ns,
    output cutoff_t        o_cutoff
);

  localparam int AGE_SEC_W = 3;
  localparam int NS_DIFF_W = 33;
  localparam logic [31:0] NS_1S = 32'd1_000_000_000;
  localparam logic [31:0] NS_2S = 32'd2_000_000_000;
  localparam logic [31:0] NS_3S = 32'd3_000_000_000;
  localparam logic [31:0] NS_4S = 32'd4_000_000_000;

  logic    [         31:0] age_r;
  logic    [AGE_SEC_W-1:0] age_sec_r;
  logic    [AGE_SEC_W-1:0] age_sec_nxt;
  logic    [         31:0] age_rem_r;
  logic    [         31:0] age_whole_ns;
  logic    [AGE_SEC_W-1:0] age_rem_sec_r;

  logic    [NS_DIFF_W-1:0] ns_diff;
  logic    [NS_DIFF_W-1:0] ns_diff_r;
  logic    [ SEC_LO_W-1:0] sec_lo_r;
  cutoff_t                 cutoff_r;

  // Whole seconds of the age-out time
  always_comb begin
    if (i_age_out_ns >= NS_4S) begin
      age_sec_nxt = AGE_SEC_W'(4);
    end else if (i_age_out_ns >= NS_3S) begin
      age_sec_nxt = AGE_SEC_W'(3);
    end else if (i_age_out_ns >= NS_2S) begin
      age_sec_nxt = AGE_SEC_W'(2);
    end else if (i_age_out_ns >= NS_1S) begin
      age_sec_nxt = AGE_SEC_W'(1);
    end else begin
      age_sec_nxt = '0;
    end
  end

  always_comb begin
    case (age_sec_r)
      AGE_SEC_W'(1): age_whole_ns = NS_1S;
      AGE_SEC_W'(2): age_whole_ns = NS_2S;
      AGE_SEC_W'(3): age_whole_ns = NS_3S;
      AGE_SEC_W'(4): age_whole_ns = NS_4S;
      default:       age_whole_ns = '0;
    endcase
  end

  // The split follows the register through reset, so the first scrub visit after reset already
  // uses the programmed age-out time
  always_ff @(posedge i_clk) begin
    age_r         <= i_age_out_ns;
    age_sec_r     <= age_sec_nxt;
    age_rem_r     <= age_r - age_whole_ns;
    age_rem_sec_r <= age_sec_r;
  end

  // Bus time less the remainder, then borrow a second if the ns went negative
  assign ns_diff = {1'b0, i_ns} - {1'b0, age_rem_r};

  always_ff @(posedge i_clk) begin
    ns_diff_r <= ns_diff;
    sec_lo_r  <= i_sec_lo - SEC_LO_W'(age_rem_sec_r);
  end

  always_ff @(posedge i_clk) begin
    if (ns_diff_r[NS_DIFF_W-1]) begin
      cutoff_r.ns     <= ns_diff_r[31:0] + NS_PER_SEC;
      cutoff_r.sec_lo <= sec_lo_r - SEC_LO_W'(1);
    end else begin
      cutoff_r.ns     <= ns_diff_r[31:0];
      cutoff_r.sec_lo <= sec_lo_r;
    end
  end

  assign o_cutoff = cutoff_r;

`ifndef SYNTHESIS
  // Remainder below one second
  a_rem_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n, 3
  ) |-> age_rem_r < NS_PER_SEC);
`endif

endmodule
