// Concurrent assertions of the lh_hist proof, for simulation
module lh_hist_sva #(
    parameter  int CNT_W   = lh_pkg::HIST_CNT_W,
    parameter  int BINS    = lh_pkg::HIST_BINS,
    localparam int RECS    = (BINS + lh_pkg::HIST_BINS_PER_REC - 1) / lh_pkg::HIST_BINS_PER_REC,
    localparam int GROUP_W = (RECS > 1) ? $clog2(RECS) : 1
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input lh_pkg::hist_cfg_t                  i_cfg,
    input logic                               i_smp_valid,
    input lh_pkg::hist_smp_t                  i_smp,
    input logic                               o_rec_valid,
    input logic                               i_rec_ready,
    input lh_pkg::rec_t                       o_rec,
    input logic                [         2:0] state_r,
    input logic                [         1:0] drain_r,
    input logic                [ GROUP_W-1:0] group_r,
    input logic                               active_bank_r,
    input logic                               swap,
    input logic                               pending_r,
    input logic                [         1:0] req_count,
    input logic                               smp_bank_r,
    input logic                [         1:0] stage1_valid,
    input logic                [         1:0] stage2_valid,
    input logic                [         1:0] stage2_bank,
    input logic                [         1:0] stage3_valid,
    input logic                [         1:0] stage3_bank,
    input logic                [1:0][     5:0] stage3_bin,
    input logic                [         1:0] stage4_valid,
    input logic                [         1:0] stage4_bank,
    input logic                [1:0][     5:0] stage4_bin,
    input logic                [1:0][CNT_W-1:0] stage4_count,
    input logic [1:0][1:0][BINS-1:0][CNT_W-1:0] counts
);

  import lh_pkg::*;

  localparam int STAGES = 4;
  localparam int SUM_W = CNT_W + 3;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_DRAIN = 3'd1;
  localparam logic [2:0] ST_LAT = 3'd3;
  localparam logic [2:0] ST_SKEW = 3'd4;
  localparam logic [2:0] ST_LAST = 3'd5;

  // Followed histogram and bin, moved on at every reset so that each run follows several
  logic follow_skew_r;
  logic [HIST_BIN_W-1:0] pick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_skew_r <= !follow_skew_r;
      pick_r        <= HIST_BIN_W'((int'(pick_r) + 29) % BINS);
    end
  end

  // Bin of a value: below the base it is 0, and past the last bin it is the last bin
  function automatic logic [HIST_BIN_W-1:0] bin_of(input logic [31:0] value, input logic [31:0] base,
                                                   input logic [4:0] shift, input logic signed_value);
    logic below;
    logic [31:0] scaled;
    below  = signed_value ? ($signed(value) < $signed(base)) : (value < base);
    scaled = (value - base) >> shift;
    if (below) begin
      return '0;
    end else if (scaled >= 32'(BINS)) begin
      return HIST_BIN_W'(BINS - 1);
    end
    return HIST_BIN_W'(scaled);
  endfunction

  function automatic logic [CNT_W-1:0] sat_add(input logic [CNT_W-1:0] count, input logic [SUM_W-1:0] add);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(count) + add;
    return (sum > SUM_W'(CNT_MAX)) ? CNT_MAX : sum[CNT_W-1:0];
  endfunction

  // Samples of the followed histogram that fall in the followed bin
  logic take;
  logic hit;
  logic [HIST_BIN_W-1:0] entry_bin;

  always_comb begin
    if (follow_skew_r) begin
      take      = i_smp_valid && i_smp.skew_valid && i_cfg.enable;
      entry_bin = bin_of(i_smp.skew, i_cfg.skew_base, i_cfg.skew_shift, 1'b1);
    end else begin
      take      = i_smp_valid && i_smp.lat_valid && i_cfg.enable;
      entry_bin = bin_of(i_smp.latency, i_cfg.lat_base, i_cfg.lat_shift, 1'b0);
    end
    hit = take && (entry_bin == pick_r);
  end

  // Own copy of the update pipeline: valid, hit and bank tag of each stage
  logic [STAGES:1] valid_r;
  logic [STAGES:1] hit_r;
  logic [STAGES:1] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      hit_r   <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], take};
      hit_r   <= {hit_r[STAGES-1:1], hit};
    end
    tag_r <= {tag_r[STAGES-1:1], active_bank_r};
  end

  // The followed array's view
  logic side;
  logic frozen_bank;
  logic [BINS-1:0][CNT_W-1:0] active_counts;
  logic [BINS-1:0][CNT_W-1:0] frozen_counts;
  logic [CNT_W-1:0] active_count;
  logic [CNT_W-1:0] frozen_count;
  logic [SUM_W-1:0] active_flight;
  logic [SUM_W-1:0] frozen_flight;

  assign side          = follow_skew_r;
  assign frozen_bank   = !active_bank_r;
  assign active_counts = counts[side][active_bank_r];
  assign frozen_counts = counts[side][frozen_bank];
  assign active_count  = active_counts[pick_r];
  assign frozen_count  = frozen_counts[pick_r];

  always_comb begin
    active_flight = '0;
    frozen_flight = '0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      if (hit_r[stage] && tag_r[stage] == active_bank_r) begin
        active_flight = active_flight + 1'b1;
      end
      if (hit_r[stage] && tag_r[stage] == frozen_bank) begin
        frozen_flight = frozen_flight + 1'b1;
      end
    end
  end

  // Dump progress for the followed bin
  logic [GROUP_W-1:0] pick_group;
  logic pick_cleared;
  logic rec_has_pick;
  logic [2:0] pick_slot;
  logic [HIST_CNT_W-1:0] rec_count;
  rec_hist_bins_t bins_rec;
  logic deliver;

  assign pick_group = GROUP_W'(pick_r / HIST_BINS_PER_REC);
  assign pick_cleared = (state_r == ST_LAT && !side && group_r > pick_group)
      || (state_r == ST_SKEW && (!side || group_r > pick_group)) || (state_r == ST_LAST);

  assign bins_rec = rec_hist_bins_t'(o_rec);
  assign pick_slot = 3'(pick_r - bins_rec.first_bin);
  assign rec_has_pick = o_rec_valid && (bins_rec.rtype == REC_HIST_BINS) && (bins_rec.skew_hist == side)
      && (bins_rec.first_bin <= pick_r) && (int'(pick_r) < int'(bins_rec.first_bin) + HIST_BINS_PER_REC);
  assign rec_count = bins_rec.counts[pick_slot];
  assign deliver = rec_has_pick && i_rec_ready;

  // Samples since the last snapshot, and those of the snapshot not yet dumped
  logic [CNT_W-1:0] live_r;
  logic [CNT_W-1:0] snap_r;
  logic snap_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      snap_r      <= '0;
      snap_open_r <= 1'b0;
    end else begin
      if (swap) begin
        snap_r      <= sat_add(live_r, SUM_W'(hit));
        live_r      <= '0;
        snap_open_r <= 1'b1;
      end else begin
        live_r <= sat_add(live_r, SUM_W'(hit));
        if (deliver) begin
          snap_open_r <= 1'b0;
        end
      end
    end
  end

  // Only a stage that has not reached the write since the snapshot may carry the frozen bank
  logic tags_ok;

  always_comb begin
    tags_ok = 1'b1;
    for (int stage = 1; stage <= STAGES; stage++) begin
      if (valid_r[stage] && tag_r[stage] != active_bank_r
          && !(state_r == ST_DRAIN && stage > int'(drain_r))) begin
        tags_ok = 1'b0;
      end
    end
  end

  // Deliveries of the followed bin, for the testbench
  int unsigned dump_count;

  initial dump_count = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && deliver && snap_r != '0) begin
      dump_count <= dump_count + 1;
    end
  end

  // A request is taken at once when idle, waits while a dump runs, and starts in the first idle cycle
  a_req_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) state_r == ST_IDLE && req_count != '0 |-> swap);
  a_req_waits :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      state_r != ST_IDLE && req_count != '0 |=> pending_r || swap);
  a_pending_starts :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) state_r == ST_IDLE && pending_r |-> swap);
  a_swap_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) swap |-> state_r == ST_IDLE);

  // The followed bin is dumped exactly once per snapshot, with every sample taken before the snapshot
  a_swap_after_dump :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) swap |-> !snap_open_r);
  a_dump_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) rec_has_pick |-> snap_open_r);
  a_dump_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) rec_has_pick |-> rec_count == HIST_CNT_W'(snap_r));

  // Samples since the snapshot are held in the live bank
  a_live :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) live_r == sat_add(active_count, active_flight));

  // The frozen bank holds the snapshot until its dump clears the bin, and nothing after that
  a_frozen :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      snap_open_r && !pick_cleared |-> snap_r == sat_add(frozen_count, frozen_flight));
  a_cleared_waiting :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      snap_open_r && pick_cleared |-> rec_has_pick && frozen_count == '0 && frozen_flight == '0);
  a_open_busy :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) snap_open_r |-> state_r != ST_IDLE);
  a_frozen_empty :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !snap_open_r |-> frozen_count == '0 && frozen_flight == '0);
  a_closed_state :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      !snap_open_r |-> state_r == ST_IDLE || pick_cleared);
  a_rec_state :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_rec_valid |-> state_r inside {ST_LAT, ST_SKEW, ST_LAST});
  a_rec_after_clear :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) rec_has_pick |-> pick_cleared);
  a_group_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(group_r) < RECS);
  a_state_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) state_r <= ST_LAST);

  // The update pipeline agrees with our copy, and reaches the frozen bank only while it drains
  a_stage1 :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      stage1_valid[side] == valid_r[1] && (!valid_r[1] || smp_bank_r == tag_r[1]));
  a_stage2 :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      stage2_valid[side] == valid_r[2] && (!valid_r[2] || stage2_bank[side] == tag_r[2]));
  a_stage3 :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      stage3_valid[side] == valid_r[3]
      && (!valid_r[3] || (stage3_bank[side] == tag_r[3] && (stage3_bin[side] == pick_r) == hit_r[3])));
  a_stage4 :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      stage4_valid[side] == valid_r[4]
      && (!valid_r[4] || (stage4_bank[side] == tag_r[4] && (stage4_bin[side] == pick_r) == hit_r[4])));
  a_stage4_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      hit_r[4] |-> stage4_count[side] == counts[side][tag_r[4]][pick_r]);
  a_hit_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (hit_r & ~valid_r) == '0);
  a_tag_frozen :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) tags_ok);

endmodule

bind lh_hist lh_hist_sva #(
    .CNT_W(CNT_W),
    .BINS (BINS)
) u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (i_cfg),
    .i_smp_valid  (i_smp_valid),
    .i_smp        (i_smp),
    .o_rec_valid  (o_rec_valid),
    .i_rec_ready  (i_rec_ready),
    .o_rec        (o_rec),
    .state_r      (state_r),
    .drain_r      (drain_r),
    .group_r      (group_r),
    .active_bank_r(active_bank_r),
    .swap         (swap),
    .pending_r    (pending_r),
    .req_count    (req_count),
    .smp_bank_r   (smp_bank_r),
    .stage1_valid ({skew_valid_r, lat_valid_r}),
    .stage2_valid ({u_skew.diff_valid_r, u_lat.diff_valid_r}),
    .stage2_bank  ({u_skew.diff_bank_r, u_lat.diff_bank_r}),
    .stage3_valid ({u_skew.bin_valid_r, u_lat.bin_valid_r}),
    .stage3_bank  ({u_skew.bin_bank_r, u_lat.bin_bank_r}),
    .stage3_bin   ({u_skew.bin_r, u_lat.bin_r}),
    .stage4_valid ({u_skew.read_valid_r, u_lat.read_valid_r}),
    .stage4_bank  ({u_skew.read_bank_r, u_lat.read_bank_r}),
    .stage4_bin   ({u_skew.read_bin_r, u_lat.read_bin_r}),
    .stage4_count ({u_skew.count_cur, u_lat.count_cur}),
    .counts       ({u_skew.count_r, u_lat.count_r})
);
