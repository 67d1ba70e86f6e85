// Per-feed latency and skew histograms with a lossless snapshot and dump
//
// Matcher samples are counted in the active bank of a latency and a skew histogram, one sample per cycle. A snapshot
// swaps the active bank, waits until every update tagged with the old bank has been written, and then sends a header
// record and 22 bin records from the frozen bank, clearing each bin as it is loaded for output. A snapshot asked for
// during a dump waits one deep, later requests are merged into it, and it starts once the dump has been accepted.
module lh_hist #(
    parameter int FEED  = 0,
    parameter int CNT_W = lh_pkg::HIST_CNT_W,
    parameter int BINS  = lh_pkg::HIST_BINS
) (
    input logic i_clk,
    input logic i_rst_n,

    input lh_pkg::tod_bus_t  i_tod,
    input lh_pkg::hist_cfg_t i_cfg,

    // Samples from the matcher
    input logic              i_smp_valid,
    input lh_pkg::hist_smp_t i_smp,

    // Dump records to the record writer
    output logic         o_rec_valid,
    input  logic         i_rec_ready,
    output lh_pkg::rec_t o_rec,

    output lh_pkg::hist_sts_t o_sts
);

  import lh_pkg::*;

  localparam int TOTAL_W = 40;
  localparam int STAT_W = lh_pkg::CNT_W;
  localparam int RECS = (BINS + HIST_BINS_PER_REC - 1) / HIST_BINS_PER_REC;
  localparam int GROUP_W = (RECS > 1) ? $clog2(RECS) : 1;
  localparam int MERGED_W = 16;
  localparam int INDEX_W = 16;
  localparam int PERIOD_W = 8;
  localparam int REQ_W = 2;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(RECS - 1);
  localparam logic [MERGED_W-1:0] MERGED_MAX = '1;
  localparam logic [3:0] SOURCE = (FEED == 0) ? SRC_HIST0 : SRC_HIST1;

  // Updates still in flight after a swap: sample register, difference, bin and read stages. The header may be
  // built once all four have passed, so the drain lasts exactly that many cycles.
  localparam int DRAIN_CYCLES = 4;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(DRAIN_CYCLES - 1);

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_DRAIN = 3'd1,
    ST_HDR   = 3'd2,
    ST_LAT   = 3'd3,
    ST_SKEW  = 3'd4,
    ST_LAST  = 3'd5
  } state_e;

  // Bus copy
  ts_t        tod_time_r;
  logic [3:0] tod_epoch_r;
  logic       sec_edge_r;

  // Reset clears the copy as it clears the bus. A snapshot in the first cycle after a one-cycle reset
  // would otherwise take the time from before the reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_time_r  <= '0;
      tod_epoch_r <= '0;
      sec_edge_r  <= 1'b0;
    end else begin
      tod_time_r  <= i_tod.now;
      tod_epoch_r <= i_tod.epoch;
      sec_edge_r  <= i_tod.sec_edge;
    end
  end

  // A step needs no action here, because its change of seconds is not a boundary and the epoch is captured anyway
  logic unused_stepped;
  assign unused_stepped = i_tod.stepped;

  // Sample register
  logic active_bank_r;
  logic lat_take;
  logic skew_take;
  logic lat_valid_r;
  logic skew_valid_r;
  logic smp_bank_r;
  rlat_t latency_r;
  rival_t skew_r;
  rlat_t lat_base_r;
  logic [4:0] lat_shift_r;
  rival_t skew_base_r;
  logic [4:0] skew_shift_r;

  assign lat_take  = i_smp_valid && i_smp.lat_valid && i_cfg.enable;
  assign skew_take = i_smp_valid && i_smp.skew_valid && i_cfg.enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_valid_r  <= 1'b0;
      skew_valid_r <= 1'b0;
    end else begin
      lat_valid_r  <= lat_take;
      skew_valid_r <= skew_take;
    end
  end

  always_ff @(posedge i_clk) begin
    smp_bank_r   <= active_bank_r;
    latency_r    <= i_smp.latency;
    skew_r       <= i_smp.skew;
    lat_base_r   <= i_cfg.lat_base;
    lat_shift_r  <= i_cfg.lat_shift;
    skew_base_r  <= i_cfg.skew_base;
    skew_shift_r <= i_cfg.skew_shift;
  end

  // Histograms
  state_e                                    state_r;
  logic   [          GROUP_W-1:0]            group_r;
  logic                                      frozen_bank;
  logic                                      lat_clear;
  logic                                      skew_clear;
  logic                                      hdr_load;
  logic   [HIST_BINS_PER_REC-1:0][CNT_W-1:0] lat_bins;
  logic   [HIST_BINS_PER_REC-1:0][CNT_W-1:0] skew_bins;
  logic   [          TOTAL_W-1:0]            lat_total;
  logic   [          TOTAL_W-1:0]            skew_total;
  logic                                      lat_sat_frozen;
  logic                                      skew_sat_frozen;
  logic   [                  1:0]            lat_sat_bank;
  logic   [                  1:0]            skew_sat_bank;
  logic   [                  1:0]            lat_inflight;
  logic   [                  1:0]            skew_inflight;

  assign frozen_bank = !active_bank_r;

  lh_hist_array #(
      .CNT_W       (CNT_W),
      .SIGNED_VALUE(1'b0),
      .BINS        (BINS)
  ) u_lat (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_smp_valid  (lat_valid_r),
      .i_smp_bank   (smp_bank_r),
      .i_smp_value  (latency_r),
      .i_base       (lat_base_r),
      .i_shift      (lat_shift_r),
      .i_dump_bank  (frozen_bank),
      .i_dump_group (group_r),
      .i_dump_clear (lat_clear),
      .i_total_clear(hdr_load),
      .o_dump_bins  (lat_bins),
      .o_dump_total (lat_total),
      .o_dump_sat   (lat_sat_frozen),
      .o_sat        (lat_sat_bank),
      .o_inflight   (lat_inflight)
  );

  lh_hist_array #(
      .CNT_W       (CNT_W),
      .SIGNED_VALUE(1'b1),
      .BINS        (BINS)
  ) u_skew (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_smp_valid  (skew_valid_r),
      .i_smp_bank   (smp_bank_r),
      .i_smp_value  (skew_r),
      .i_base       (skew_base_r),
      .i_shift      (skew_shift_r),
      .i_dump_bank  (frozen_bank),
      .i_dump_group (group_r),
      .i_dump_clear (skew_clear),
      .i_total_clear(hdr_load),
      .o_dump_bins  (skew_bins),
      .o_dump_total (skew_total),
      .o_dump_sat   (skew_sat_frozen),
      .o_sat        (skew_sat_bank),
      .o_inflight   (skew_inflight)
  );

  // Periodic request
  logic [PERIOD_W-1:0] sec_count_r;
  logic [PERIOD_W-1:0] sec_count_nxt;
  logic                period_due;
  logic                periodic_req;

  assign period_due   = ({1'b0, sec_count_r} + 1'b1) >= {1'b0, i_cfg.snap_period};
  assign periodic_req = sec_edge_r && (i_cfg.snap_period != '0) && period_due;

  always_comb begin
    sec_count_nxt = sec_count_r;
    if (i_cfg.snap_period == '0 || periodic_req) begin
      sec_count_nxt = '0;
    end else if (sec_edge_r) begin
      sec_count_nxt = sec_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sec_count_r <= '0;
    end else begin
      sec_count_r <= sec_count_nxt;
    end
  end

  // Snapshot control
  logic   [   REQ_W-1:0] req_count;
  logic   [   REQ_W-1:0] req_extra;
  logic                  busy;
  logic                  out_free;
  logic                  swap;
  logic                  dump_end;

  logic                  pending_r;
  logic   [MERGED_W-1:0] pend_merged_r;
  logic                  pending_nxt;
  logic   [MERGED_W-1:0] pend_merged_nxt;
  logic   [MERGED_W-1:0] snap_merged_r;
  logic   [MERGED_W-1:0] snap_merged_nxt;
  logic   [ INDEX_W-1:0] snap_index_r;
  ts_t                   snap_time_r;
  logic   [         3:0] snap_epoch_r;
  logic   [  STAT_W-1:0] merged_add;
  state_e                state_nxt;
  logic   [ GROUP_W-1:0] group_nxt;
  logic   [ DRAIN_W-1:0] drain_r;
  logic   [ DRAIN_W-1:0] drain_nxt;
  logic   [  STAT_W-1:0] cnt_snapshots_r;
  logic   [  STAT_W-1:0] cnt_merged_r;
  logic                  done_r;
  logic                  out_valid_r;

  assign req_count = REQ_W'(i_cfg.snap_req) + REQ_W'(periodic_req);
  assign req_extra = (req_count == '0) ? '0 : req_count - 1'b1;
  assign busy      = (state_r != ST_IDLE);
  assign out_free  = !out_valid_r || i_rec_ready;
  assign swap      = !busy && (pending_r || (req_count != '0));
  assign dump_end  = (state_r == ST_LAST) && out_free;

  function automatic logic [MERGED_W-1:0] merged_sum(input logic [MERGED_W-1:0] base,
                                                     input logic [REQ_W-1:0] add);
    logic [MERGED_W:0] sum;
    sum = {1'b0, base} + (MERGED_W + 1)'(add);
    return sum[MERGED_W] ? MERGED_MAX : sum[MERGED_W-1:0];
  endfunction

  always_comb begin
    pending_nxt     = pending_r;
    pend_merged_nxt = pend_merged_r;
    snap_merged_nxt = snap_merged_r;
    merged_add      = '0;

    if (swap) begin
      pending_nxt     = 1'b0;
      pend_merged_nxt = '0;
      if (pending_r) begin
        snap_merged_nxt = merged_sum(pend_merged_r, req_count);
        merged_add      = STAT_W'(req_count);
      end else begin
        snap_merged_nxt = merged_sum('0, req_extra);
        merged_add      = STAT_W'(req_extra);
      end
    end else if (busy && (req_count != '0)) begin
      pending_nxt = 1'b1;
      if (pending_r) begin
        pend_merged_nxt = merged_sum(pend_merged_r, req_count);
        merged_add      = STAT_W'(req_count);
      end else begin
        pend_merged_nxt = merged_sum(pend_merged_r, req_extra);
        merged_add      = STAT_W'(req_extra);
      end
    end
  end

  always_comb begin
    state_nxt  = state_r;
    group_nxt  = group_r;
    drain_nxt  = drain_r;
    hdr_load   = 1'b0;
    lat_clear  = 1'b0;
    skew_clear = 1'b0;

    unique case (state_r)
      ST_IDLE: begin
        if (swap) begin
          state_nxt = ST_DRAIN;
          drain_nxt = '0;
        end
      end
      ST_DRAIN: begin
        drain_nxt = drain_r + 1'b1;
        if (drain_r == DRAIN_LAST) begin
          state_nxt = ST_HDR;
        end
      end
      ST_HDR: begin
        if (out_free) begin
          hdr_load  = 1'b1;
          group_nxt = '0;
          state_nxt = ST_LAT;
        end
      end
      ST_LAT: begin
        if (out_free) begin
          lat_clear = 1'b1;
          group_nxt = group_r + 1'b1;
          if (group_r == LAST_GROUP) begin
            group_nxt = '0;
            state_nxt = ST_SKEW;
          end
        end
      end
      ST_SKEW: begin
        if (out_free) begin
          skew_clear = 1'b1;
          group_nxt  = group_r + 1'b1;
          if (group_r == LAST_GROUP) begin
            group_nxt = '0;
            state_nxt = ST_LAST;
          end
        end
      end
      ST_LAST: begin
        if (out_free) begin
          state_nxt = ST_IDLE;
        end
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      group_r         <= '0;
      drain_r         <= '0;
      active_bank_r   <= 1'b0;
      pending_r       <= 1'b0;
      pend_merged_r   <= '0;
      snap_merged_r   <= '0;
      snap_index_r    <= '0;
      cnt_snapshots_r <= '0;
      cnt_merged_r    <= '0;
      done_r          <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      group_r       <= group_nxt;
      drain_r       <= drain_nxt;
      pending_r     <= pending_nxt;
      pend_merged_r <= pend_merged_nxt;
      snap_merged_r <= snap_merged_nxt;
      cnt_merged_r  <= cnt_merged_r + merged_add;
      done_r        <= dump_end;
      if (swap) begin
        active_bank_r   <= !active_bank_r;
        snap_index_r    <= cnt_snapshots_r[INDEX_W-1:0];
        cnt_snapshots_r <= cnt_snapshots_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (swap) begin
      snap_time_r  <= tod_time_r;
      snap_epoch_r <= tod_epoch_r;
    end
  end

  // Record build
  rec_hist_hdr_t  hdr_rec;
  rec_hist_bins_t bins_rec;
  rec_t           rec_nxt;
  logic           out_load;
  rec_t           out_rec_r;

  always_comb begin
    hdr_rec                        = '0;
    hdr_rec.hdr.rtype              = REC_HIST_HDR;
    hdr_rec.hdr.source             = SOURCE;
    hdr_rec.hdr.epoch              = snap_epoch_r;
    hdr_rec.hdr.flags[RF_LAT_SAT]  = lat_sat_frozen;
    hdr_rec.hdr.flags[RF_SKEW_SAT] = skew_sat_frozen;
    hdr_rec.snap_time              = ts_to_rec(snap_time_r);
    hdr_rec.lat_total_lo           = lat_total[31:0];
    hdr_rec.lat_total_hi           = lat_total[TOTAL_W-1:32];
    hdr_rec.skew_total_lo          = skew_total[31:0];
    hdr_rec.skew_total_hi          = skew_total[TOTAL_W-1:32];
    hdr_rec.snap_index             = snap_index_r;
    hdr_rec.merged                 = snap_merged_r;
  end

  always_comb begin
    bins_rec           = '0;
    bins_rec.rtype     = REC_HIST_BINS;
    bins_rec.source    = SOURCE;
    bins_rec.skew_hist = (state_r == ST_SKEW);
    bins_rec.first_bin = HIST_BIN_W'(group_r) * HIST_BIN_W'(HIST_BINS_PER_REC);
    for (int slot = 0; slot < HIST_BINS_PER_REC; slot++) begin
      bins_rec.counts[slot] = HIST_CNT_W'((state_r == ST_SKEW) ? skew_bins[slot] : lat_bins[slot]);
    end
  end

  assign rec_nxt  = hdr_load ? rec_t'(hdr_rec) : rec_t'(bins_rec);
  assign out_load = hdr_load || lat_clear || skew_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
    end else if (i_rec_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_rec_r <= rec_nxt;
    end
  end

  assign o_rec_valid = out_valid_r;
  assign o_rec       = out_rec_r;

  // Sample counters
  logic [STAT_W-1:0] cnt_lat_r;
  logic [STAT_W-1:0] cnt_skew_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_lat_r  <= '0;
      cnt_skew_r <= '0;
    end else begin
      cnt_lat_r  <= cnt_lat_r + STAT_W'(lat_take);
      cnt_skew_r <= cnt_skew_r + STAT_W'(skew_take);
    end
  end

  // Status
  always_comb begin
    o_sts                  = '0;
    o_sts.dump_busy        = busy;
    o_sts.snap_pending     = pending_r;
    o_sts.active_bank      = active_bank_r;
    o_sts.lat_sat          = lat_sat_bank[active_bank_r];
    o_sts.skew_sat         = skew_sat_bank[active_bank_r];
    o_sts.cnt_snapshots    = cnt_snapshots_r;
    o_sts.cnt_merged       = cnt_merged_r;
    o_sts.cnt_lat_samples  = cnt_lat_r;
    o_sts.cnt_skew_samples = cnt_skew_r;
    o_sts.evt_done         = done_r;
  end

`ifndef SYNTHESIS
  // Output held while stalled
  property p_rec_stable;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_rst_n && o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
        o_rec
    );
  endproperty
  a_rec_stable :
  assert property (p_rec_stable)
  else $error("lh_hist: o_rec changed while stalled");

  // No record offered in reset
  property p_rec_reset;
    @(posedge i_clk) !i_rst_n |=> !o_rec_valid;
  endproperty
  a_rec_reset :
  assert property (p_rec_reset)
  else $error("lh_hist: o_rec_valid after reset");

  // The frozen bank has no update in flight once the dump starts
  property p_frozen_drained;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (state_r inside {ST_HDR, ST_LAT, ST_SKEW, ST_LAST})
          |-> !lat_inflight[frozen_bank] && !skew_inflight[frozen_bank]
              && !((lat_valid_r || skew_valid_r) && (smp_bank_r == frozen_bank));
  endproperty
  a_frozen_drained :
  assert property (p_frozen_drained)
  else $error("lh_hist: dump started with updates of the frozen bank in flight");

  // New samples are always tagged with the active bank
  property p_tag_active;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n)) (lat_valid_r || skew_valid_r) |-> (smp_bank_r == $past(
        active_bank_r
    ));
  endproperty
  a_tag_active :
  assert property (p_tag_active)
  else $error("lh_hist: sample tagged with the wrong bank");

  // The bank swaps only while idle. Reset may also clear the bank, seen in the first cycle after it.
  property p_swap_idle;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
        i_rst_n
    ) && (active_bank_r != $past(
        active_bank_r
    )) |-> $past(
        state_r == ST_IDLE
    ) && (state_r == ST_DRAIN);
  endproperty
  a_swap_idle :
  assert property (p_swap_idle)
  else $error("lh_hist: bank swapped outside idle");

  // A pending snapshot starts in the next idle cycle
  property p_pending_only_busy;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && pending_r && (state_r == ST_IDLE) |=> (state_r == ST_DRAIN) && !pending_r;
  endproperty
  a_pending_only_busy :
  assert property (p_pending_only_busy)
  else $error("lh_hist: pending snapshot not started");

  property p_state_legal;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r inside {ST_IDLE, ST_DRAIN, ST_HDR, ST_LAT, ST_SKEW, ST_LAST};
  endproperty
  a_state_legal :
  assert property (p_state_legal)
  else $error("lh_hist: illegal state");
`endif

endmodule
