// Concurrent assertions of the lh_ab_match proof, for simulation
module lh_ab_match_sva (
    input logic                                                  i_clk,
    input logic                                                  i_rst_n,
    input lh_pkg::elapsed_t                                      i_elapsed,
    input logic                      [                     31:0] age_out_ns,
    input logic                                                  o_rec_valid,
    input lh_pkg::rec_t                                          o_rec,
    input logic                                                  clear_table,
    input logic                                                  issue_valid,
    input logic                      [     lh_pkg::WINDOW_W-1:0] issue_idx,
    input logic                                                  s2_valid_r,
    input logic                      [     lh_pkg::WINDOW_W-1:0] s2_idx_r,
    input lh_match_pkg::slot_state_e                             cur_state,
    input lh_match_pkg::entry_t                                  cur_entry,
    input logic                                                  is_lookup,
    input logic                                                  is_scrub,
    input logic                                                  cur_aged,
    input logic                                                  in_window,
    input logic                                                  do_install,
    input logic                                                  do_evict,
    input logic                                                  do_pair,
    input logic                                                  do_dup,
    input logic                                                  do_late,
    input logic                                                  do_retire,
    input lh_match_pkg::slot_wr_t                                wr_nxt,
    input lh_match_pkg::rec_req_t                                req_nxt,
    input lh_match_pkg::slot_wr_t                                wr_r,
    input lh_match_pkg::slot_wr_t                                wr_ram_r,
    input lh_match_pkg::rec_req_t                                req_r,
    input logic                      [lh_match_pkg::ENTRY_W-1:0] ram_rd_data,
    input lh_pkg::elapsed_t                                      elapsed_seen,
    input logic                                                  record_last_valid,
    input logic                      [    lh_pkg::ELAPSED_W-1:0] record_last_mark,
    input logic                                                  record_mark_new,
    input logic                                                  record_was_valid,
    input logic                                                  record_same_slot,
    input logic                                                  record_crowded
);

  import lh_pkg::*;
  import lh_match_pkg::*;

  localparam int REC_LATENCY = 4;

  logic [15:0] lfsr_r;
  logic chosen_r;
  logic [WINDOW_W-1:0] slot_r;
  slot_state_e shadow_state_r;
  logic written_r;
  entry_t shadow_entry_r;
  entry_t ram_word_r;
  logic ram_read_r;
  entry_t ram_read_word_r;
  logic [REC_LATENCY-1:0] req_valid_r;
  logic [REC_LATENCY-1:0] req_pair_r;
  logic wr_here;
  logic s2_here;
  slot_state_e expect_state;
  entry_t expect_entry;
  logic consumes;
  logic reports_entry;
  logic [1:0][SLOT_W-1:0] slot_past_r;
  logic [1:0][31:0] age_past_r;
  logic [SLOT_W-1:0] visit_age;
  logic [SLOT_W-1:0] visit_threshold;
  int unsigned fwd_checks;
  logic last_valid_r;
  logic [ELAPSED_W-1:0] last_mark_r;
  logic before_valid_r;
  logic [ELAPSED_W-1:0] before_mark_r;
  logic mark_new;
  logic before_valid;
  logic [ELAPSED_W-1:0] before_mark;
  logic crowded;
  logic mark_new_r;
  logic was_valid_r;
  logic same_slot_r;
  logic [1:0] mark_valid_past_r;
  logic [1:0] crowded_past_r;
  int unsigned crowded_checks;
  int unsigned alone_checks;
  int unsigned aged_retires;
  int unsigned age_checks;

  initial fwd_checks = 0;
  initial aged_retires = 0;
  initial age_checks = 0;
  initial crowded_checks = 0;
  initial alone_checks = 0;

  // Followed slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r   <= 16'h3C5A;
      chosen_r <= 1'b0;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
      // A clear leaves every slot empty, so the view can start again on another slot there
      if (clear_table) begin
        chosen_r <= 1'b0;
      end else if (!chosen_r && issue_valid && lfsr_r[0]) begin
        chosen_r <= 1'b1;
        slot_r   <= issue_idx;
      end
    end
  end

  // Reference view of the followed slot and its SRAM word. It is trusted only after a write that
  // follows the pick, because the slot may hold an entry from before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_table) begin
      shadow_state_r <= SLOT_EMPTY;
    end else if (wr_r.en && wr_r.idx == slot_r && chosen_r) begin
      shadow_state_r <= wr_r.state;
    end
    if (!i_rst_n || !chosen_r) begin
      written_r <= 1'b0;
    end else if (wr_r.en && wr_r.idx == slot_r) begin
      written_r <= 1'b1;
    end
    if (wr_r.en && wr_r.idx == slot_r) begin
      shadow_entry_r <= wr_r.entry;
    end
    if (wr_ram_r.en && wr_ram_r.idx == slot_r) begin
      ram_word_r <= wr_ram_r.entry;
    end
    ram_read_r      <= i_rst_n && chosen_r && written_r && issue_valid && issue_idx == slot_r;
    ram_read_word_r <= ram_word_r;
    if (!i_rst_n) begin
      req_valid_r <= '0;
      req_pair_r  <= '0;
    end else begin
      req_valid_r <= {req_valid_r[REC_LATENCY-2:0], req_r.kind != RK_NONE};
      req_pair_r  <= {req_pair_r[REC_LATENCY-2:0], req_r.kind == RK_PAIR};
    end
  end

  // Checked reads of the followed slot, for the testbench
  always @(posedge i_clk) begin
    if (i_rst_n && s2_here) begin
      fwd_checks <= fwd_checks + 1;
    end
  end

  // Elapsed slot number and age-out time of the last two cycles
  always_ff @(posedge i_clk) begin
    slot_past_r <= {slot_past_r[0], i_elapsed.count[SLOT_LO+:SLOT_W]};
    age_past_r  <= {age_past_r[0], age_out_ns};
  end

  assign visit_age = slot_past_r[1] - cur_entry.installed;
  assign visit_threshold = age_past_r[1] >= 32'd2_097_151 ? SLOT_W'(2047) : SLOT_W'(age_past_r[1] >> SLOT_LO);

  // Visits that checked an entry's age, and retirements by age, for the testbench
  always @(posedge i_clk) begin
    if (i_rst_n && is_scrub && cur_state == SLOT_PENDING) begin
      age_checks <= age_checks + 1;
    end
    if (i_rst_n && is_scrub && cur_state == SLOT_PENDING && cur_aged && in_window) begin
      aged_retires <= aged_retires + 1;
    end
  end

  assign wr_here = wr_r.en && wr_r.idx == slot_r;
  assign s2_here = chosen_r && written_r && s2_valid_r && s2_idx_r == slot_r;
  assign expect_state = wr_here ? wr_r.state : shadow_state_r;
  assign expect_entry = wr_here ? wr_r.entry : shadow_entry_r;
  assign consumes = do_pair || do_evict || do_retire;
  assign reports_entry = req_nxt.kind == RK_PAIR || req_nxt.kind == RK_SOLO_ENTRY;

  // Newest write at every distance, once the followed slot has been written since reset
  a_fwd_state :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) s2_here |-> cur_state == expect_state);
  a_fwd_entry :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      s2_here && expect_state != SLOT_EMPTY |-> cur_entry == expect_entry);

  // The SRAM returns the followed word as it was before a write in the same cycle
  a_ram_read :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      ram_read_r |-> entry_t'(ram_rd_data) == ram_read_word_r);

  // One outcome per operation, each message either installed or reported
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(
      {do_install, do_evict, do_pair, do_dup, do_late, do_retire}
  ));
  a_msg_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      is_lookup |-> (do_install || do_evict) != (do_pair || do_late || do_dup));

  // A pending entry is reported exactly when the same operation replaces it
  a_entry_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      s2_valid_r && cur_state == SLOT_PENDING |-> consumes == reports_entry && consumes == wr_nxt.en);
  a_write_state :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      wr_nxt.en |-> wr_nxt.idx == s2_idx_r &&
      (do_pair ? wr_nxt.state == SLOT_PAIRED :
       do_retire ? wr_nxt.state == SLOT_EMPTY : wr_nxt.state == SLOT_PENDING));
  a_report_pending :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      reports_entry |-> s2_valid_r && cur_state == SLOT_PENDING);

  // Age-out on the elapsed count and the clamped age-out time of the visit's own cycle, and the
  // install slot of the cycle after the lookup
  a_age_rule :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      is_scrub && cur_state == SLOT_PENDING |-> cur_aged == (visit_age > visit_threshold));
  a_retire_rule :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      is_scrub && cur_state == SLOT_PENDING |-> do_retire == (cur_aged || !in_window));
  a_install_slot :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      do_install || do_evict |-> wr_nxt.entry.installed == slot_past_r[0]);

  // Marks on the elapsed copy that the record stage sees, the one before the last at full width
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r      <= 1'b0;
      before_valid_r    <= 1'b0;
      mark_new_r        <= 1'b0;
      mark_valid_past_r <= '0;
    end else begin
      last_valid_r      <= elapsed_seen.mark_valid;
      before_valid_r    <= before_valid;
      mark_new_r        <= mark_new;
      mark_valid_past_r <= {mark_valid_past_r[0], elapsed_seen.mark_valid};
    end
    last_mark_r    <= elapsed_seen.mark;
    before_mark_r  <= before_mark;
    was_valid_r    <= last_valid_r;
    same_slot_r    <= elapsed_seen.mark[ELAPSED_W-1:SLOT_LO] == last_mark_r[ELAPSED_W-1:SLOT_LO];
    crowded_past_r <= {crowded_past_r[0], crowded};
  end

  assign mark_new = elapsed_seen.mark_valid && (!last_valid_r || elapsed_seen.mark != last_mark_r);
  assign before_valid = mark_new ? last_valid_r : before_valid_r;
  assign before_mark = mark_new ? last_mark_r : before_mark_r;
  assign crowded = before_valid && before_mark[ELAPSED_W-1:SLOT_LO] == elapsed_seen.mark[ELAPSED_W-1:SLOT_LO];

  // New marks checked after one in the same slot and after one in another, for the testbench
  always @(posedge i_clk) begin
    if (i_rst_n && mark_new && before_valid) begin
      if (crowded) begin
        crowded_checks <= crowded_checks + 1;
      end else begin
        alone_checks <= alone_checks + 1;
      end
    end
  end

  // Two steps or sets in one slot, two cycles after the mark shows
  a_crowded :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      mark_valid_past_r[1] |-> record_crowded == crowded_past_r[1]);
  a_last_mark :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      record_last_valid == last_valid_r && record_last_mark == last_mark_r);
  a_mark_valid_past :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) mark_valid_past_r[0] == last_valid_r);
  a_crowded_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      elapsed_seen.mark_valid && !mark_new |-> crowded == crowded_past_r[0]);
  a_mark_new :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) record_mark_new == mark_new_r);
  a_mark_pair :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      mark_new_r |-> record_was_valid == was_valid_r && record_same_slot == same_slot_r);

  // One record out per request, four cycles later, of the kind asked for
  a_rec_out :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_rec_valid == req_valid_r[REC_LATENCY-1]);
  a_rec_kind :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_rec_valid |-> (o_rec[3:0] == 4'(REC_PAIR)) == req_pair_r[REC_LATENCY-1] &&
      (o_rec[3:0] == 4'(REC_PAIR) || o_rec[3:0] == 4'(REC_SOLO)));

endmodule

bind lh_ab_match lh_ab_match_sva u_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_elapsed  (i_elapsed),
    .age_out_ns (i_cfg.age_out_ns),
    .o_rec_valid(o_rec_valid),
    .o_rec      (o_rec),
    .clear_table(clear_table),
    .issue_valid(issue_valid),
    .issue_idx  (issue_idx),
    .s2_valid_r (s2_valid_r),
    .s2_idx_r   (s2_idx_r),
    .cur_state  (cur_state),
    .cur_entry  (cur_entry),
    .is_lookup  (is_lookup),
    .is_scrub   (is_scrub),
    .cur_aged   (cur_aged),
    .in_window  (in_window),
    .do_install (do_install),
    .do_evict   (do_evict),
    .do_pair    (do_pair),
    .do_dup     (do_dup),
    .do_late    (do_late),
    .do_retire  (do_retire),
    .wr_nxt     (wr_nxt),
    .req_nxt    (req_nxt),
    .wr_r       (wr_r),
    .wr_ram_r   (wr_ram_r),
    .req_r      (req_r),
    .ram_rd_data(u_table.ram_rd_data),
    .elapsed_seen(elapsed_r),
    .record_last_valid(u_record.last_valid_r),
    .record_last_mark(u_record.last_mark_r),
    .record_mark_new(u_record.mark_new_r),
    .record_was_valid(u_record.mark_was_valid_r),
    .record_same_slot(u_record.mark_same_slot_r),
    .record_crowded(u_record.mark_crowded_r)
);
