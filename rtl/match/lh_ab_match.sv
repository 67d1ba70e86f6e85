// A/B line matcher of one feed. Each stamped message is looked up in a 4,096-slot pairing table indexed by
// sequence[11:0] and is installed, paired with the other line's copy, or reported in a one-sided record. A scrubber
// uses idle cycles to retire entries that left the window or aged out on the counter's step-free elapsed count, so
// steps never age an entry. Lookups and visits share one pipeline whose in-flight writes are forwarded to every
// later read of the same slot, so the outcome is that of handling the operations one at a time.
module lh_ab_match
  import lh_pkg::*;
  import lh_match_pkg::*;
#(
    parameter int FEED = 0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  tod_bus_t         i_tod,
    input  elapsed_t         i_elapsed,
    input  match_cfg_t       i_cfg,
    input  logic             i_msg_valid,
    output logic             o_msg_ready,
    input  smsg_t            i_msg,
    output logic             o_rec_valid,
    output rec_t             o_rec,
    input  logic       [4:0] i_rec_level,
    output logic             o_smp_valid,
    output hist_smp_t        o_smp,
    output match_sts_t       o_sts
);

  localparam int GATE_W = 6;
  localparam int PENDING_W = WINDOW_W + 1;

  // Bus and commands
  // Bus copy; the second edge and step marks are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  tod_bus_t                      tod_r;
  /* verilator lint_on UNUSEDSIGNAL */
  elapsed_t                      elapsed_r;
  logic        [THRESHOLD_W-1:0] threshold_r;
  logic                          ready_r;
  logic                          flush_r;
  logic                          resync_r;
  logic                          clear_table;

  // Issue
  logic                          lookup;
  logic                          scrub_want;
  logic                          scrub_go;
  logic                          scrub_pause;
  logic                          issue_valid;
  logic        [   WINDOW_W-1:0] issue_idx;
  logic        [   WINDOW_W-1:0] scrub_ptr_r;
  logic        [     GATE_W-1:0] gate_level;
  logic        [            3:0] rec_inflight;

  // Read stage
  logic                          s1_valid_r;
  logic                          s1_scrub_r;
  logic        [   WINDOW_W-1:0] s1_idx_r;
  smsg_t                         s1_msg_r;
  slot_state_e                   tbl_state;
  entry_t                        tbl_entry;
  logic        [     SLOT_W-1:0] s1_age;
  logic                          s1_same_prev;
  logic        [      SEQ_W-1:0] s1_dist_high;
  logic        [      SEQ_W-1:0] s1_dist_prev;
  logic        [   SEQ_HI_W-1:0] s1_base_high;
  logic        [   SEQ_HI_W-1:0] s1_base_prev;
  logic                          s1_aged_tbl;

  // Resolve stage
  logic                          s2_valid_r;
  logic                          s2_scrub_r;
  logic        [   WINDOW_W-1:0] s2_idx_r;
  smsg_t                         s2_msg_r;
  slot_state_e                   s2_state_r;
  entry_t                        s2_entry_r;
  logic                          s2_same_prev_r;
  logic        [      SEQ_W-1:0] s2_dist_high_r;
  logic        [      SEQ_W-1:0] s2_dist_prev_r;
  logic        [   SEQ_HI_W-1:0] s2_base_high_r;
  logic        [   SEQ_HI_W-1:0] s2_base_prev_r;
  logic                          s2_aged_tbl_r;

  logic                          fwd_prev;
  slot_state_e                   cur_state;
  entry_t                        cur_entry;
  logic                          cur_aged;
  logic        [      SEQ_W-1:0] high_dist;
  logic        [   SEQ_HI_W-1:0] window_base;
  entry_t                        msg_entry;
  logic                          is_lookup;
  logic                          is_scrub;
  logic                          late;
  logic                          ahead;
  logic                          same_seq;
  logic                          in_window;

  // Outcomes
  logic                          do_install;
  logic                          do_evict;
  logic                          do_pair;
  logic                          do_dup;
  logic                          do_late;
  logic                          do_retire;
  logic                          set_high;
  slot_wr_t                      wr_nxt;
  rec_req_t                      req_nxt;

  // Write stage and high-water sequence
  slot_wr_t                      wr_r;
  slot_wr_t                      wr_ram_r;
  rec_req_t                      req_r;
  logic                          set_high_r;
  logic        [      SEQ_W-1:0] high_r;
  logic                          high_valid_r;

  // Counters, one cycle behind the resolve stage to keep the adds off its path
  logic                          count_lookup_r;
  logic                          count_install_r;
  logic                          count_pair_r;
  logic                          count_dup_r;
  logic                          count_late_r;
  logic                          count_evict_r;
  logic                          count_retire_r;
  logic                          count_clear_r;
  logic                          scrub_pause_r;
  logic        [  PENDING_W-1:0] pending_r;
  logic        [  PENDING_W-1:0] pending_nxt;
  logic        [      CNT_W-1:0] cnt_lookups_r;
  logic        [      CNT_W-1:0] cnt_installs_r;
  logic        [      CNT_W-1:0] cnt_pairs_r;
  logic        [      CNT_W-1:0] cnt_late_r;
  logic        [      CNT_W-1:0] cnt_dup_r;
  logic        [      CNT_W-1:0] cnt_aged_seq_r;
  logic        [      CNT_W-1:0] cnt_aged_r;
  logic        [      CNT_W-1:0] cnt_flushed_r;
  logic        [      CNT_W-1:0] cnt_stamp_invalid_r;
  logic        [      CNT_W-1:0] cnt_scrub_pause_r;
  logic                          stamp_invalid;

  // Bus and elapsed copies and commands. Reset clears the copies as it clears the bus, because after a
  // one-cycle reset they would otherwise show the time from before the reset for a cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_r     <= '0;
      elapsed_r <= '0;
    end else begin
      tod_r     <= i_tod;
      elapsed_r <= i_elapsed;
    end
  end

  // Age-out threshold in slots, followed through reset like the register
  always_ff @(posedge i_clk) begin
    threshold_r <= age_threshold(i_cfg.age_out_ns);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r  <= 1'b0;
      flush_r  <= 1'b0;
      resync_r <= 1'b0;
    end else begin
      ready_r  <= 1'b1;
      flush_r  <= i_cfg.flush;
      resync_r <= i_cfg.resync;
    end
  end

  assign clear_table = flush_r || resync_r;
  assign o_msg_ready = ready_r && i_rst_n;

  // Issue: a lookup whenever a message is offered, else a scrub visit if the record path has room
  assign lookup = i_msg_valid && o_msg_ready;
  assign gate_level = GATE_W'(i_rec_level) + GATE_W'(rec_inflight) + GATE_W'(s1_valid_r) +
      GATE_W'(s2_valid_r);
  assign scrub_want = ready_r && i_rst_n && !i_msg_valid && i_cfg.scrub_en;
  assign scrub_go = scrub_want && (gate_level < GATE_W'(SCRUB_GATE));
  assign scrub_pause = scrub_want && !scrub_go;
  assign issue_valid = lookup || scrub_go;
  assign issue_idx = lookup ? i_msg.seq[WINDOW_W-1:0] : scrub_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_ptr_r <= '0;
    end else if (scrub_go) begin
      scrub_ptr_r <= scrub_ptr_r + WINDOW_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_scrub_r <= !lookup;
    s1_idx_r   <= issue_idx;
    s1_msg_r   <= i_msg;
  end

  // Table read with forwarding from the write stage and the write before it
  lh_match_table u_table (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_rd_en (issue_valid),
      .i_rd_idx(issue_idx),
      .i_s1_idx(s1_idx_r),
      .o_state (tbl_state),
      .o_entry (tbl_entry),
      .i_wr    (wr_r),
      .i_wr_ram(wr_ram_r),
      .i_flush (clear_table)
  );

  // Read stage: the operation now resolving may write this slot and move H, so we prepare both
  // the table's view and the view after that operation, and the resolve stage picks one. An entry
  // that operation installs takes the elapsed slot we age against now, so it is never aged here.
  assign s1_same_prev = s2_valid_r && (s2_idx_r == s1_idx_r);
  assign s1_dist_high = high_r - s1_msg_r.seq;
  assign s1_dist_prev = s2_msg_r.seq - s1_msg_r.seq;
  assign s1_base_high = (s1_idx_r <= high_r[WINDOW_W-1:0]) ? high_r[SEQ_W-1:WINDOW_W] :
      high_r[SEQ_W-1:WINDOW_W] - SEQ_HI_W'(1);
  assign s1_base_prev = (s1_idx_r <= s2_msg_r.seq[WINDOW_W-1:0]) ? s2_msg_r.seq[SEQ_W-1:WINDOW_W] :
      s2_msg_r.seq[SEQ_W-1:WINDOW_W] - SEQ_HI_W'(1);
  assign s1_age = elapsed_r.count[SLOT_LO+:SLOT_W] - tbl_entry.installed;
  assign s1_aged_tbl = s1_age > SLOT_W'(threshold_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_scrub_r     <= s1_scrub_r;
    s2_idx_r       <= s1_idx_r;
    s2_msg_r       <= s1_msg_r;
    s2_state_r     <= clear_table ? SLOT_EMPTY : tbl_state;
    s2_entry_r     <= tbl_entry;
    s2_same_prev_r <= s1_same_prev;
    s2_dist_high_r <= s1_dist_high;
    s2_dist_prev_r <= s1_dist_prev;
    s2_base_high_r <= s1_base_high;
    s2_base_prev_r <= s1_base_prev;
    s2_aged_tbl_r  <= s1_aged_tbl;
  end

  // Resolve stage: the slot as left by the operation just ahead
  assign fwd_prev = s2_same_prev_r && wr_r.en;
  assign cur_state = fwd_prev ? wr_r.state : s2_state_r;
  assign cur_entry = fwd_prev ? wr_r.entry : s2_entry_r;
  assign cur_aged = !fwd_prev && s2_aged_tbl_r;
  assign high_dist = set_high_r ? s2_dist_prev_r : s2_dist_high_r;
  assign window_base = set_high_r ? s2_base_prev_r : s2_base_high_r;

  assign is_lookup = s2_valid_r && !s2_scrub_r;
  assign is_scrub = s2_valid_r && s2_scrub_r;

  // Serial comparison with H: late at H - WINDOW or below, ahead when past H
  assign late = high_valid_r && !high_dist[SEQ_W-1] && (high_dist[SEQ_W-2:WINDOW_W] != '0);
  assign ahead = !high_valid_r || high_dist[SEQ_W-1];
  assign same_seq = (cur_entry.seq_hi == s2_msg_r.seq[SEQ_W-1:WINDOW_W]);
  assign in_window = !high_valid_r || (cur_entry.seq_hi == window_base);

  always_comb begin
    msg_entry.seq_hi    = s2_msg_r.seq[SEQ_W-1:WINDOW_W];
    msg_entry.line      = s2_msg_r.line;
    msg_entry.winner    = s2_msg_r.winner;
    msg_entry.latency   = s2_msg_r.latency;
    msg_entry.lat_valid = s2_msg_r.lat_valid;
    msg_entry.flags     = s2_msg_r.flags;
    msg_entry.epoch     = s2_msg_r.epoch;
    msg_entry.sec_lo    = s2_msg_r.stamp.sec[SEC_LO_W-1:0];
    msg_entry.ns        = s2_msg_r.stamp.ns[NS_W-1:0];
    msg_entry.subns     = s2_msg_r.stamp.subns;
    msg_entry.installed = elapsed_r.count[SLOT_LO+:SLOT_W];
  end

  always_comb begin
    do_install = 1'b0;
    do_evict   = 1'b0;
    do_pair    = 1'b0;
    do_dup     = 1'b0;
    do_late    = 1'b0;
    do_retire  = 1'b0;
    if (is_lookup) begin
      if (late) begin
        do_late = 1'b1;
      end else begin
        case (cur_state)
          SLOT_PENDING: begin
            if (!same_seq) begin
              do_evict = 1'b1;
            end else if (cur_entry.line != s2_msg_r.line) begin
              do_pair = 1'b1;
            end else begin
              do_dup = 1'b1;
            end
          end
          SLOT_PAIRED: begin
            if (same_seq) begin
              do_dup = 1'b1;
            end else begin
              do_install = 1'b1;
            end
          end
          default: begin
            do_install = 1'b1;
          end
        endcase
      end
    end
    if (is_scrub && cur_state == SLOT_PENDING && (!in_window || cur_aged)) begin
      do_retire = 1'b1;
    end
  end

  assign set_high = is_lookup && !late && ahead;

  // Slot write
  always_comb begin
    wr_nxt.en    = do_install || do_evict || do_pair || do_retire;
    wr_nxt.idx   = s2_idx_r;
    wr_nxt.state = SLOT_PENDING;
    wr_nxt.entry = msg_entry;
    if (do_pair) begin
      wr_nxt.state = SLOT_PAIRED;
    end
    if (do_retire) begin
      wr_nxt.state = SLOT_EMPTY;
      wr_nxt.entry = cur_entry;
    end
  end

  // Record request
  always_comb begin
    req_nxt.kind   = RK_NONE;
    req_nxt.reason = REASON_NONE;
    req_nxt.idx    = s2_idx_r;
    req_nxt.entry  = cur_entry;
    req_nxt.msg    = s2_msg_r;
    if (do_pair) begin
      req_nxt.kind = RK_PAIR;
    end
    if (do_late) begin
      req_nxt.kind   = RK_SOLO_MSG;
      req_nxt.reason = REASON_LATE;
    end
    if (do_dup) begin
      req_nxt.kind   = RK_SOLO_MSG;
      req_nxt.reason = REASON_DUPLICATE;
    end
    if (do_evict) begin
      req_nxt.kind   = RK_SOLO_ENTRY;
      req_nxt.reason = REASON_AGED_SEQ;
    end
    if (do_retire) begin
      req_nxt.kind   = RK_SOLO_ENTRY;
      req_nxt.reason = REASON_AGED;
    end
  end

  // Write stage registers; a flush or resync drops the write of the operation it follows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r.en    <= 1'b0;
      req_r.kind <= RK_NONE;
      set_high_r <= 1'b0;
    end else begin
      wr_r.en    <= wr_nxt.en && !clear_table;
      req_r.kind <= req_nxt.kind;
      set_high_r <= set_high;
    end
  end

  // The SRAM write port gets its own copy of the write, since its data fans out to every macro row
  // and would otherwise load the forwarding path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ram_r.en <= 1'b0;
    end else begin
      wr_ram_r.en <= wr_nxt.en && !clear_table;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_ram_r.idx   <= wr_nxt.idx;
    wr_ram_r.state <= wr_nxt.state;
    wr_ram_r.entry <= wr_nxt.entry;
  end

  always_ff @(posedge i_clk) begin
    wr_r.idx     <= wr_nxt.idx;
    wr_r.state   <= wr_nxt.state;
    wr_r.entry   <= wr_nxt.entry;
    req_r.reason <= req_nxt.reason;
    req_r.idx    <= req_nxt.idx;
    req_r.entry  <= req_nxt.entry;
    req_r.msg    <= req_nxt.msg;
  end

  // High-water sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_valid_r <= 1'b0;
      high_r       <= '0;
    end else begin
      if (set_high) begin
        high_r <= s2_msg_r.seq;
      end
      if (resync_r) begin
        high_valid_r <= 1'b0;
      end else if (set_high) begin
        high_valid_r <= 1'b1;
      end
    end
  end

  // Outcomes seen by the counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_lookup_r  <= 1'b0;
      count_install_r <= 1'b0;
      count_pair_r    <= 1'b0;
      count_dup_r     <= 1'b0;
      count_late_r    <= 1'b0;
      count_evict_r   <= 1'b0;
      count_retire_r  <= 1'b0;
      count_clear_r   <= 1'b0;
      scrub_pause_r   <= 1'b0;
    end else begin
      count_lookup_r  <= is_lookup;
      count_install_r <= do_install;
      count_pair_r    <= do_pair;
      count_dup_r     <= do_dup;
      count_late_r    <= do_late;
      count_evict_r   <= do_evict;
      count_retire_r  <= do_retire;
      count_clear_r   <= clear_table;
      scrub_pause_r   <= scrub_pause;
    end
  end

  // Pending entries and outcome counters
  always_comb begin
    pending_nxt = pending_r;
    if (count_install_r) begin
      pending_nxt = pending_r + PENDING_W'(1);
    end
    if (count_pair_r || count_retire_r) begin
      pending_nxt = pending_r - PENDING_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r           <= '0;
      cnt_lookups_r       <= '0;
      cnt_installs_r      <= '0;
      cnt_pairs_r         <= '0;
      cnt_late_r          <= '0;
      cnt_dup_r           <= '0;
      cnt_aged_seq_r      <= '0;
      cnt_aged_r          <= '0;
      cnt_flushed_r       <= '0;
      cnt_stamp_invalid_r <= '0;
      cnt_scrub_pause_r   <= '0;
    end else begin
      if (count_clear_r) begin
        pending_r     <= '0;
        cnt_flushed_r <= cnt_flushed_r + CNT_W'(pending_nxt);
      end else begin
        pending_r <= pending_nxt;
      end
      cnt_lookups_r       <= cnt_lookups_r + CNT_W'(count_lookup_r);
      cnt_installs_r      <= cnt_installs_r + CNT_W'(count_install_r || count_evict_r);
      cnt_pairs_r         <= cnt_pairs_r + CNT_W'(count_pair_r);
      cnt_late_r          <= cnt_late_r + CNT_W'(count_late_r);
      cnt_dup_r           <= cnt_dup_r + CNT_W'(count_dup_r);
      cnt_aged_seq_r      <= cnt_aged_seq_r + CNT_W'(count_evict_r);
      cnt_aged_r          <= cnt_aged_r + CNT_W'(count_retire_r);
      cnt_stamp_invalid_r <= cnt_stamp_invalid_r + CNT_W'(stamp_invalid);
      cnt_scrub_pause_r   <= cnt_scrub_pause_r + CNT_W'(scrub_pause_r);
    end
  end

  // Records and samples
  lh_match_record #(
      .FEED(FEED)
  ) u_record (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sec          (tod_r.now.sec),
      .i_epoch        (tod_r.epoch),
      .i_elapsed      (elapsed_r),
      .i_req          (req_r),
      .o_rec_valid    (o_rec_valid),
      .o_rec          (o_rec),
      .o_smp_valid    (o_smp_valid),
      .o_smp          (o_smp),
      .o_stamp_invalid(stamp_invalid),
      .o_inflight     (rec_inflight)
  );

  // Status
  always_comb begin
    o_sts.high_valid        = high_valid_r;
    o_sts.high_seq          = high_r;
    o_sts.pending           = pending_r;
    o_sts.cnt_lookups       = cnt_lookups_r;
    o_sts.cnt_installs      = cnt_installs_r;
    o_sts.cnt_pairs         = cnt_pairs_r;
    o_sts.cnt_late          = cnt_late_r;
    o_sts.cnt_dup           = cnt_dup_r;
    o_sts.cnt_aged_seq      = cnt_aged_seq_r;
    o_sts.cnt_aged          = cnt_aged_r;
    o_sts.cnt_flushed       = cnt_flushed_r;
    o_sts.cnt_stamp_invalid = cnt_stamp_invalid_r;
    o_sts.cnt_scrub_pause   = cnt_scrub_pause_r;
  end

  // Age-out time clamped to 2^21 - 1 ns, in whole slots. The ns below a slot are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [THRESHOLD_W-1:0] age_threshold(input logic [31:0] age_ns);
    if (age_ns[31:AGE_CLAMP_W] != '0) begin
      return '1;
    end
    return age_ns[AGE_CLAMP_W-1:SLOT_LO];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Shadow of the table, written where the table is written. The resolve stage must see exactly the
  // shadow plus the write still in the write stage, at every distance between operations.
  logic        [WINDOW-1:0][1:0] shadow_state;
  entry_t                        shadow_entry [WINDOW];
  slot_state_e                   expect_state;
  entry_t                        expect_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_table) begin
      shadow_state <= '0;
    end else if (wr_r.en) begin
      shadow_state[wr_r.idx] <= wr_r.state;
    end
    if (wr_r.en) begin
      shadow_entry[wr_r.idx] <= wr_r.entry;
    end
  end

  assign expect_state = (wr_r.en && wr_r.idx == s2_idx_r) ? wr_r.state :
      slot_state_e'(shadow_state[s2_idx_r]);
  assign expect_entry = (wr_r.en && wr_r.idx == s2_idx_r) ? wr_r.entry : shadow_entry[s2_idx_r];

  a_fwd_state :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) s2_valid_r |-> cur_state == expect_state);

  a_fwd_entry :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      s2_valid_r && cur_state != SLOT_EMPTY |-> cur_entry == expect_entry);

  // State encoding
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) s2_valid_r |-> cur_state != 2'b11);

  // A lookup either installs its message or reports it in a record, never both or neither
  a_msg_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      is_lookup |-> (do_install || do_evict) != (do_pair || do_late || do_dup));

  // A pending entry leaves the table exactly when a record reports it
  a_entry_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      s2_valid_r && cur_state == SLOT_PENDING |->
      (do_pair || do_evict || do_retire) == (req_nxt.kind == RK_PAIR || req_nxt.kind == RK_SOLO_ENTRY));

  // At most one outcome per operation
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(
      {do_install, do_evict, do_pair, do_dup, do_late, do_retire}
  ));

  // Ready only out of reset
  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_msg_ready);

  // Pending count never exceeds the table
  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) pending_r <= PENDING_W'(WINDOW));

  // The scrubber never issues with the record path at or above the gate
  a_scrub_gate :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      scrub_go |-> int'(i_rec_level) + int'(rec_inflight) + int'(s1_valid_r) + int'(s2_valid_r) < SCRUB_GATE);

  // Age rule: a visit of cycle c ages its entry on i_elapsed and the clamped AGE_OUT_NS of cycle c, at
  // every forwarding distance, and an install of cycle c keeps the slot of i_elapsed of cycle c + 1
  logic [       1:0][SLOT_W-1:0] check_slot_r;
  logic [       1:0][      31:0] check_age_ns_r;
  logic [SLOT_W-1:0]             check_visit_age;
  logic [      31:0]             check_age_ns;

  always_ff @(posedge i_clk) begin
    check_slot_r   <= {check_slot_r[0], i_elapsed.count[SLOT_LO+:SLOT_W]};
    check_age_ns_r <= {check_age_ns_r[0], i_cfg.age_out_ns};
  end

  assign check_visit_age = check_slot_r[1] - cur_entry.installed;
  assign check_age_ns = check_age_ns_r[1] > 32'd2_097_151 ? 32'd2_097_151 : check_age_ns_r[1];

  a_age_rule :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      is_scrub && cur_state == SLOT_PENDING |-> cur_aged == (32'(check_visit_age) > check_age_ns >> SLOT_LO));

  a_retire_rule :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      is_scrub && cur_state == SLOT_PENDING |-> do_retire == (cur_aged || !in_window));

  a_install_slot :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      do_install || do_evict |-> wr_nxt.entry.installed == check_slot_r[0]);

  // Exactness rule of a table stamp, on the bus and elapsed copies of the write stage: the same epoch,
  // and not installed before the slot of the last step or set, nor in it when the step or set before
  // the last fell in that slot too. Each record leaves four cycles after its request.
  logic                              check_last_valid_r;
  logic [ELAPSED_W-1:0]              check_last_mark_r;
  logic                              check_before_valid_r;
  logic [ELAPSED_W-1:0]              check_before_mark_r;
  logic                              check_mark_new;
  logic                              check_before_valid;
  logic [ELAPSED_W-1:0]              check_before_mark;
  logic                              check_crowded;
  logic [ELAPSED_W-SLOT_LO-1:0]      check_mark_diff;
  logic [             SLOT_W:0]      check_mark_age;
  logic [             SLOT_W:0]      check_entry_age;
  logic                              check_entry_exact;
  logic [                  3:0]      check_solo_stamp_r;
  logic [                  3:0]      check_pair_stamp_r;
  logic [                  3:0]      check_pair_skew_r;
  logic [                  3:0][1:0] check_kind_r;

  // Marks on the elapsed copy, the one before the last held at full width
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_last_valid_r   <= 1'b0;
      check_before_valid_r <= 1'b0;
    end else begin
      check_last_valid_r   <= elapsed_r.mark_valid;
      check_before_valid_r <= check_before_valid;
    end
    check_last_mark_r   <= elapsed_r.mark;
    check_before_mark_r <= check_before_mark;
  end

  assign check_mark_new = elapsed_r.mark_valid &&
      (!check_last_valid_r || elapsed_r.mark != check_last_mark_r);
  assign check_before_valid = check_mark_new ? check_last_valid_r : check_before_valid_r;
  assign check_before_mark = check_mark_new ? check_last_mark_r : check_before_mark_r;
  assign check_crowded = check_before_valid &&
      check_before_mark[ELAPSED_W-1:SLOT_LO] == elapsed_r.mark[ELAPSED_W-1:SLOT_LO];

  always_comb begin
    check_mark_diff = elapsed_r.count[ELAPSED_W-1:SLOT_LO] - elapsed_r.mark[ELAPSED_W-1:SLOT_LO];
    check_mark_age = check_mark_diff >= (ELAPSED_W - SLOT_LO)'(WINDOW) ? (SLOT_W + 1)'(WINDOW) :
        (SLOT_W + 1)'(check_mark_diff);
    check_entry_age = (SLOT_W + 1)'(SLOT_W'(elapsed_r.count[SLOT_LO+:SLOT_W] - req_r.entry.installed));
    check_entry_exact = req_r.entry.epoch == tod_r.epoch &&
        !(elapsed_r.mark_valid && (check_entry_age > check_mark_age ||
        (check_entry_age == check_mark_age && check_crowded)));
  end

  always_ff @(posedge i_clk) begin
    check_kind_r <= {check_kind_r[2:0], req_r.kind};
    check_solo_stamp_r <= {check_solo_stamp_r[2:0], req_r.kind == RK_SOLO_MSG || check_entry_exact};
    check_pair_stamp_r <= {
      check_pair_stamp_r[2:0], req_r.entry.line == LINE_B || check_entry_exact
    };
    check_pair_skew_r <= {
      check_pair_skew_r[2:0],
      check_entry_exact &&
        req_r.entry.epoch == req_r.msg.epoch && req_r.entry.flags == '0 && req_r.msg.flags == '0
    };
  end

  // A one-sided record of an incoming message is always exact, one of an entry by the rule
  a_exact_solo :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_rec_valid && check_kind_r[3] != RK_PAIR |-> o_rec[16+RF_STAMP_VALID] == check_solo_stamp_r[3]);

  // A pair keeps A's own stamp valid, and its skew needs both stamps exact in one epoch
  a_exact_pair :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_rec_valid && check_kind_r[3] == RK_PAIR |->
      o_rec[16+RF_STAMP_VALID] == check_pair_stamp_r[3] &&
      o_rec[16+RF_SKEW_VALID] == check_pair_skew_r[3]);
`endif

endmodule
