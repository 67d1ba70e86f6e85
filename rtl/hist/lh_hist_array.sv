// One histogram of lh_hist: bin mapping, two banks of counts and the dump read port
//
// Each sample is mapped to bin clamp((value - base) >> shift, 0, 63) over two stages, then counted in the bank it was
// tagged with on entry. A read stage fetches the count and a write stage stores the saturated increment. The only
// write a read can miss is the one landing in the same cycle, so that count is forwarded from the write stage.
module lh_hist_array #(
    parameter int CNT_W = lh_pkg::HIST_CNT_W,
    parameter bit SIGNED_VALUE = 1'b0,
    parameter int BINS = lh_pkg::HIST_BINS,
    localparam int VALUE_W = 32,
    localparam int SHIFT_W = 5,
    localparam int TOTAL_W = 40,
    localparam int RECS = (BINS + lh_pkg::HIST_BINS_PER_REC - 1) / lh_pkg::HIST_BINS_PER_REC,
    localparam int GROUP_W = (RECS > 1) ? $clog2(RECS) : 1,
    localparam int BANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Samples, already registered and tagged
    input logic               i_smp_valid,
    input logic               i_smp_bank,
    input logic [VALUE_W-1:0] i_smp_value,
    input logic [VALUE_W-1:0] i_base,
    input logic [SHIFT_W-1:0] i_shift,

    // Dump port on the frozen bank
    input  logic                                            i_dump_bank,
    input  logic [                  GROUP_W-1:0]            i_dump_group,
    input  logic                                            i_dump_clear,
    input  logic                                            i_total_clear,
    output logic [lh_pkg::HIST_BINS_PER_REC-1:0][CNT_W-1:0] o_dump_bins,
    output logic [                  TOTAL_W-1:0]            o_dump_total,
    output logic                                            o_dump_sat,

    // Per-bank state
    output logic [BANKS-1:0] o_sat,
    output logic [BANKS-1:0] o_inflight
);

  import lh_pkg::*;

  localparam int DIFF_W = VALUE_W + 1;
  localparam int DUMP_IDX_W = GROUP_W + 3;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [TOTAL_W-1:0] TOTAL_MAX = '1;
  localparam int BIN_W = $clog2(BINS);
  localparam logic [HIST_BIN_W-1:0] BIN_LAST = HIST_BIN_W'(BINS - 1);

  // Difference stage
  logic                      diff_valid_r;
  logic                      diff_bank_r;
  logic signed [ DIFF_W-1:0] diff_r;
  logic        [SHIFT_W-1:0] diff_shift_r;
  logic signed [ DIFF_W-1:0] value_ext;
  logic signed [ DIFF_W-1:0] base_ext;

  assign value_ext = {SIGNED_VALUE & i_smp_value[VALUE_W-1], i_smp_value};
  assign base_ext  = {SIGNED_VALUE & i_base[VALUE_W-1], i_base};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_valid_r <= 1'b0;
    end else begin
      diff_valid_r <= i_smp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    diff_bank_r  <= i_smp_bank;
    diff_r       <= value_ext - base_ext;
    diff_shift_r <= i_shift;
  end

  // Bin stage
  logic                  bin_valid_r;
  logic                  bin_bank_r;
  logic [HIST_BIN_W-1:0] bin_r;
  logic [   VALUE_W-1:0] scaled;
  logic [HIST_BIN_W-1:0] bin_nxt;

  assign scaled = diff_r[VALUE_W-1:0] >> diff_shift_r;

  always_comb begin
    if (diff_r[DIFF_W-1]) begin
      bin_nxt = '0;
    end else if (|scaled[VALUE_W-1:BIN_W]) begin
      bin_nxt = BIN_LAST;
    end else begin
      bin_nxt = HIST_BIN_W'(scaled[BIN_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_valid_r <= 1'b0;
    end else begin
      bin_valid_r <= diff_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    bin_bank_r <= diff_bank_r;
    bin_r      <= bin_nxt;
  end

  // Count storage
  logic [     BANKS-1:0][     BINS-1:0][CNT_W-1:0] count_r;

  // Read stage
  logic                                            read_valid_r;
  logic                                            read_fwd_r;
  logic                                            read_bank_r;
  logic [HIST_BIN_W-1:0]                           read_bin_r;
  logic [     CNT_W-1:0]                           read_count_r;
  logic                                            same_bin;

  assign same_bin = read_valid_r && bin_valid_r && (read_bank_r == bin_bank_r) && (read_bin_r == bin_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      read_fwd_r   <= 1'b0;
    end else begin
      read_valid_r <= bin_valid_r;
      read_fwd_r   <= same_bin;
    end
  end

  always_ff @(posedge i_clk) begin
    read_bank_r  <= bin_bank_r;
    read_bin_r   <= bin_r;
    read_count_r <= count_r[bin_bank_r][bin_r];
  end

  // Write stage
  logic [CNT_W-1:0] count_cur;
  logic [CNT_W-1:0] count_new;
  logic [CNT_W-1:0] last_count_r;

  assign count_cur = read_fwd_r ? last_count_r : read_count_r;
  assign count_new = (count_cur == CNT_MAX) ? CNT_MAX : count_cur + 1'b1;

  always_ff @(posedge i_clk) begin
    last_count_r <= count_new;
  end

  // Bin updates and dump clears
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar bin = 0; bin < BINS; bin++) begin : g_bin
      localparam logic [GROUP_W-1:0] GROUP = GROUP_W'(bin / HIST_BINS_PER_REC);
      logic clear;
      logic write;

      assign clear = i_dump_clear && (i_dump_bank == bank[0]) && (i_dump_group == GROUP);
      assign write = read_valid_r && (read_bank_r == bank[0]) && (read_bin_r == bin[HIST_BIN_W-1:0]);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || clear) begin
          count_r[bank][bin] <= '0;
        end else if (write) begin
          count_r[bank][bin] <= count_new;
        end
      end
    end
  end

  // Totals and saturation flags
  logic [BANKS-1:0][TOTAL_W-1:0] total_r;
  logic [BANKS-1:0]              sat_r;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_total
    logic clear;
    logic write;

    assign clear = i_total_clear && (i_dump_bank == bank[0]);
    assign write = read_valid_r && (read_bank_r == bank[0]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || clear) begin
        total_r[bank] <= '0;
        sat_r[bank]   <= 1'b0;
      end else if (write) begin
        if (total_r[bank] != TOTAL_MAX) begin
          total_r[bank] <= total_r[bank] + 1'b1;
        end
        if (count_new == CNT_MAX) begin
          sat_r[bank] <= 1'b1;
        end
      end
    end
  end

  // Dump read
  for (genvar slot = 0; slot < HIST_BINS_PER_REC; slot++) begin : g_dump
    logic [DUMP_IDX_W-1:0] index;

    assign index = DUMP_IDX_W'(i_dump_group) * DUMP_IDX_W'(HIST_BINS_PER_REC) + DUMP_IDX_W'(slot);
    assign o_dump_bins[slot] = (index < DUMP_IDX_W'(BINS)) ? count_r[i_dump_bank][index[BIN_W-1:0]] : '0;
  end

  assign o_dump_total = total_r[i_dump_bank];
  assign o_dump_sat   = sat_r[i_dump_bank];
  assign o_sat        = sat_r;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_inflight
    assign o_inflight[bank] = (diff_valid_r && (diff_bank_r == bank[0]))
        || (bin_valid_r && (bin_bank_r == bank[0]))
        || (read_valid_r && (read_bank_r == bank[0]));
  end

`ifndef SYNTHESIS
  if ((1 << BIN_W) != BINS) begin : g_bad_bins
    $error("lh_hist_array expects a power-of-two number of bins");
  end

  // A clear never meets a write to the same bank
  property p_clear_not_written;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (i_dump_clear || i_total_clear) |-> !(read_valid_r && (read_bank_r == i_dump_bank));
  endproperty
  a_clear_not_written :
  assert property (p_clear_not_written)
  else $error("lh_hist_array: dump clear met an update of the same bank");

  // A forwarded read always follows a write of the same bin
  property p_forward_follows_write;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n)) read_fwd_r |-> $past(
        read_valid_r
    ) && (read_bin_r == $past(
        read_bin_r
    )) && (read_bank_r == $past(
        read_bank_r
    ));
  endproperty
  a_forward_follows_write :
  assert property (p_forward_follows_write)
  else $error("lh_hist_array: forward without a matching write");

  // Bins map only from a known value
  property p_bin_known;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n)) bin_valid_r |-> !$isunknown(
        {bin_bank_r, bin_r}
    );
  endproperty
  a_bin_known :
  assert property (p_bin_known)
  else $error("lh_hist_array: unknown bin");
`endif

endmodule
