// Matcher and histogram registers, one set of each per feed
module lh_csr_feed
  import lh_pkg::*;
  import lh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    output match_cfg_t [N_FEEDS-1:0] o_match_cfg,
    input  match_sts_t [N_FEEDS-1:0] i_match_sts,
    output hist_cfg_t  [N_FEEDS-1:0] o_hist_cfg,
    input  hist_sts_t  [N_FEEDS-1:0] i_hist_sts
);

  // Matcher word offsets
  localparam logic [4:0] M_CTRL = 5'h00;
  localparam logic [4:0] M_AGE_OUT_NS = 5'h01;
  localparam logic [4:0] M_STATUS = 5'h02;
  localparam logic [4:0] M_HIGH_SEQ = 5'h03;
  localparam logic [4:0] M_PENDING = 5'h04;
  localparam logic [4:0] M_CNT_LOOKUPS = 5'h05;
  localparam logic [4:0] M_CNT_PAIRS = 5'h06;
  localparam logic [4:0] M_CNT_LATE = 5'h07;
  localparam logic [4:0] M_CNT_DUP = 5'h08;
  localparam logic [4:0] M_CNT_AGED_SEQ = 5'h09;
  localparam logic [4:0] M_CNT_AGED = 5'h0A;
  localparam logic [4:0] M_CNT_FLUSHED = 5'h0B;
  localparam logic [4:0] M_CNT_INSTALLS = 5'h0C;
  localparam logic [4:0] M_CNT_STAMP_INVALID = 5'h0D;
  localparam logic [4:0] M_CNT_SCRUB_PAUSE = 5'h0E;

  // Histogram word offsets
  localparam logic [4:0] H_CTRL = 5'h00;
  localparam logic [4:0] H_SNAP_PERIOD = 5'h01;
  localparam logic [4:0] H_LAT_BASE = 5'h02;
  localparam logic [4:0] H_LAT_SHIFT = 5'h03;
  localparam logic [4:0] H_SKEW_BASE = 5'h04;
  localparam logic [4:0] H_SKEW_SHIFT = 5'h05;
  localparam logic [4:0] H_STATUS = 5'h06;
  localparam logic [4:0] H_CNT_SNAPSHOTS = 5'h07;
  localparam logic [4:0] H_CNT_MERGED = 5'h08;
  localparam logic [4:0] H_CNT_LAT_SAMPLES = 5'h09;
  localparam logic [4:0] H_CNT_SKEW_SAMPLES = 5'h0A;

  // Control bits
  localparam int CTRL_FLUSH = 0;
  localparam int CTRL_RESYNC = 1;
  localparam int CTRL_SNAP = 0;
  localparam int CTRL_ENABLE = 8;

  // Defaults
  localparam logic [31:0] AGE_OUT_DEFAULT = 32'd100_000;
  localparam logic [4:0] LAT_SHIFT_DEFAULT = 5'd8;
  localparam logic [31:0] SKEW_BASE_DEFAULT = -32'sd8192;
  localparam logic [4:0] SKEW_SHIFT_DEFAULT = 5'd10;

  // Address fields: block in bits 15:8, feed in bit 7, word in 6:2
  logic wr_match_block;
  logic wr_hist_block;
  logic wr_feed;
  logic [4:0] wr_word;
  csr_word_t ones;

  assign wr_match_block = i_wr.en && i_wr.addr[CSR_ADDR_W-1:8] == CSR_MATCH_BASE[CSR_ADDR_W-1:8];
  assign wr_hist_block = i_wr.en && i_wr.addr[CSR_ADDR_W-1:8] == CSR_HIST_BASE[CSR_ADDR_W-1:8];
  assign wr_feed = i_wr.addr[7];
  assign wr_word = i_wr.addr[6:2];
  assign ones = ones_written(i_wr.data, i_wr.strb);

  logic [N_FEEDS-1:0] flush_r;
  logic [N_FEEDS-1:0] resync_r;
  logic [N_FEEDS-1:0] scrub_en_r;
  logic [N_FEEDS-1:0][31:0] age_out_r;
  logic [N_FEEDS-1:0] snap_req_r;
  logic [N_FEEDS-1:0] hist_enable_r;
  logic [N_FEEDS-1:0][7:0] snap_period_r;
  logic [N_FEEDS-1:0][31:0] lat_base_r;
  logic [N_FEEDS-1:0][4:0] lat_shift_r;
  logic [N_FEEDS-1:0][31:0] skew_base_r;
  logic [N_FEEDS-1:0][4:0] skew_shift_r;

  // Per-feed registers
  for (genvar feed = 0; feed < N_FEEDS; feed++) begin : g_feed
    logic match_hit;
    logic hist_hit;
    csr_word_t match_ctrl_word;
    csr_word_t age_out_word;
    csr_word_t hist_ctrl_word;
    csr_word_t snap_period_word;
    csr_word_t lat_base_word;
    csr_word_t lat_shift_word;
    csr_word_t skew_base_word;
    csr_word_t skew_shift_word;

    assign match_hit = wr_match_block && wr_feed == 1'(feed);
    assign hist_hit = wr_hist_block && wr_feed == 1'(feed);
    assign match_ctrl_word = merge_bytes(
        csr_word_t'({scrub_en_r[feed], 8'h00}), i_wr.data, i_wr.strb
    );
    assign age_out_word = merge_bytes(age_out_r[feed], i_wr.data, i_wr.strb);
    assign hist_ctrl_word = merge_bytes(
        csr_word_t'({hist_enable_r[feed], 8'h00}), i_wr.data, i_wr.strb
    );
    assign snap_period_word = merge_bytes(csr_word_t'(snap_period_r[feed]), i_wr.data, i_wr.strb);
    assign lat_base_word = merge_bytes(lat_base_r[feed], i_wr.data, i_wr.strb);
    assign lat_shift_word = merge_bytes(csr_word_t'(lat_shift_r[feed]), i_wr.data, i_wr.strb);
    assign skew_base_word = merge_bytes(skew_base_r[feed], i_wr.data, i_wr.strb);
    assign skew_shift_word = merge_bytes(csr_word_t'(skew_shift_r[feed]), i_wr.data, i_wr.strb);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flush_r[feed] <= 1'b0;
        resync_r[feed] <= 1'b0;
        scrub_en_r[feed] <= 1'b1;
        age_out_r[feed] <= AGE_OUT_DEFAULT;
        snap_req_r[feed] <= 1'b0;
        hist_enable_r[feed] <= 1'b1;
        snap_period_r[feed] <= '0;
        lat_base_r[feed] <= '0;
        lat_shift_r[feed] <= LAT_SHIFT_DEFAULT;
        skew_base_r[feed] <= SKEW_BASE_DEFAULT;
        skew_shift_r[feed] <= SKEW_SHIFT_DEFAULT;
      end else begin
        flush_r[feed] <= match_hit && wr_word == M_CTRL && ones[CTRL_FLUSH];
        resync_r[feed] <= match_hit && wr_word == M_CTRL && ones[CTRL_RESYNC];
        snap_req_r[feed] <= hist_hit && wr_word == H_CTRL && ones[CTRL_SNAP];
        if (match_hit && wr_word == M_CTRL) scrub_en_r[feed] <= match_ctrl_word[CTRL_ENABLE];
        if (match_hit && wr_word == M_AGE_OUT_NS) age_out_r[feed] <= age_out_word;
        if (hist_hit && wr_word == H_CTRL) hist_enable_r[feed] <= hist_ctrl_word[CTRL_ENABLE];
        if (hist_hit && wr_word == H_SNAP_PERIOD) snap_period_r[feed] <= snap_period_word[7:0];
        if (hist_hit && wr_word == H_LAT_BASE) lat_base_r[feed] <= lat_base_word;
        if (hist_hit && wr_word == H_LAT_SHIFT) lat_shift_r[feed] <= lat_shift_word[4:0];
        if (hist_hit && wr_word == H_SKEW_BASE) skew_base_r[feed] <= skew_base_word;
        if (hist_hit && wr_word == H_SKEW_SHIFT) skew_shift_r[feed] <= skew_shift_word[4:0];
      end
    end

    assign o_match_cfg[feed].flush = flush_r[feed];
    assign o_match_cfg[feed].resync = resync_r[feed];
    assign o_match_cfg[feed].scrub_en = scrub_en_r[feed];
    assign o_match_cfg[feed].age_out_ns = age_out_r[feed];
    assign o_hist_cfg[feed].enable = hist_enable_r[feed];
    assign o_hist_cfg[feed].snap_req = snap_req_r[feed];
    assign o_hist_cfg[feed].snap_period = snap_period_r[feed];
    assign o_hist_cfg[feed].lat_base = lat_base_r[feed];
    assign o_hist_cfg[feed].lat_shift = lat_shift_r[feed];
    assign o_hist_cfg[feed].skew_base = skew_base_r[feed];
    assign o_hist_cfg[feed].skew_shift = skew_shift_r[feed];

    // verilator lint_off UNUSEDSIGNAL
    logic unused_bits;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_bits = ^{
        match_ctrl_word[31:9],
        match_ctrl_word[7:0],
        hist_ctrl_word[31:9],
        hist_ctrl_word[7:0],
        snap_period_word[31:8],
        lat_shift_word[31:5],
        skew_shift_word[31:5],
        i_hist_sts[feed].evt_done
    };
  end

  // Read decode
  logic rd_match_block;
  logic rd_hist_block;
  logic rd_feed;
  logic [4:0] rd_word_index;
  csr_word_t rd_word;
  csr_word_t rd_data_r;
  match_sts_t match_sel;
  hist_sts_t hist_sel;

  assign rd_match_block = i_rd.addr[CSR_ADDR_W-1:8] == CSR_MATCH_BASE[CSR_ADDR_W-1:8];
  assign rd_hist_block = i_rd.addr[CSR_ADDR_W-1:8] == CSR_HIST_BASE[CSR_ADDR_W-1:8];
  assign rd_feed = i_rd.addr[7];
  assign rd_word_index = i_rd.addr[6:2];
  assign match_sel = i_match_sts[rd_feed];
  assign hist_sel = i_hist_sts[rd_feed];

  always_comb begin
    rd_word = '0;
    if (rd_match_block) begin
      case (rd_word_index)
        M_CTRL:              rd_word = csr_word_t'({scrub_en_r[rd_feed], 8'h00});
        M_AGE_OUT_NS:        rd_word = age_out_r[rd_feed];
        M_STATUS:            rd_word = csr_word_t'(match_sel.high_valid);
        M_HIGH_SEQ:          rd_word = match_sel.high_seq;
        M_PENDING:           rd_word = csr_word_t'(match_sel.pending);
        M_CNT_LOOKUPS:       rd_word = match_sel.cnt_lookups;
        M_CNT_PAIRS:         rd_word = match_sel.cnt_pairs;
        M_CNT_LATE:          rd_word = match_sel.cnt_late;
        M_CNT_DUP:           rd_word = match_sel.cnt_dup;
        M_CNT_AGED_SEQ:      rd_word = match_sel.cnt_aged_seq;
        M_CNT_AGED:          rd_word = match_sel.cnt_aged;
        M_CNT_FLUSHED:       rd_word = match_sel.cnt_flushed;
        M_CNT_INSTALLS:      rd_word = match_sel.cnt_installs;
        M_CNT_STAMP_INVALID: rd_word = match_sel.cnt_stamp_invalid;
        M_CNT_SCRUB_PAUSE:   rd_word = match_sel.cnt_scrub_pause;
        default:             rd_word = '0;
      endcase
    end
    if (rd_hist_block) begin
      case (rd_word_index)
        H_CTRL:             rd_word = csr_word_t'({hist_enable_r[rd_feed], 8'h00});
        H_SNAP_PERIOD:      rd_word = csr_word_t'(snap_period_r[rd_feed]);
        H_LAT_BASE:         rd_word = lat_base_r[rd_feed];
        H_LAT_SHIFT:        rd_word = csr_word_t'(lat_shift_r[rd_feed]);
        H_SKEW_BASE:        rd_word = skew_base_r[rd_feed];
        H_SKEW_SHIFT:       rd_word = csr_word_t'(skew_shift_r[rd_feed]);
        H_STATUS: begin
          rd_word = csr_word_t'({
            hist_sel.skew_sat,
            hist_sel.lat_sat,
            hist_sel.active_bank,
            hist_sel.snap_pending,
            hist_sel.dump_busy
          });
        end
        H_CNT_SNAPSHOTS:    rd_word = hist_sel.cnt_snapshots;
        H_CNT_MERGED:       rd_word = hist_sel.cnt_merged;
        H_CNT_LAT_SAMPLES:  rd_word = hist_sel.cnt_lat_samples;
        H_CNT_SKEW_SAMPLES: rd_word = hist_sel.cnt_skew_samples;
        default:            rd_word = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd.en) begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ones;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_ones = ^{ones[31:2], hist_sel.evt_done};

`ifndef SYNTHESIS
  // Soft-reset and snapshot commands are single-cycle pulses
  a_flush_pulse :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      |(flush_r | resync_r | snap_req_r) |=> !(|(flush_r | resync_r | snap_req_r)));
`endif

endmodule
