// Proof checker of lh_ab_match: forwarding at every distance, one record per message, and the age rule
module lh_ab_match_fv (
    input logic                                                       i_clk,
    input logic                                                       i_rst_n,
    input lh_pkg::elapsed_t                                           i_elapsed,
    input logic                      [                     31:0]      age_out_ns,
    input logic                                                       o_rec_valid,
    input lh_pkg::rec_t                                               o_rec,
    input logic                                                       clear_table,
    input logic                                                       issue_valid,
    input logic                      [     lh_pkg::WINDOW_W-1:0]      issue_idx,
    input logic                                                       s2_valid_r,
    input logic                      [     lh_pkg::WINDOW_W-1:0]      s2_idx_r,
    input lh_match_pkg::slot_state_e                                  s2_state_r,
    input lh_match_pkg::entry_t                                       s2_entry_r,
    input lh_match_pkg::slot_state_e                                  cur_state,
    input lh_match_pkg::entry_t                                       cur_entry,
    input logic                                                       is_lookup,
    input logic                                                       is_scrub,
    input logic                                                       cur_aged,
    input logic                                                       in_window,
    input logic                                                       do_install,
    input logic                                                       do_evict,
    input logic                                                       do_pair,
    input logic                                                       do_dup,
    input logic                                                       do_late,
    input logic                                                       do_retire,
    input lh_match_pkg::slot_wr_t                                     wr_nxt,
    input lh_match_pkg::rec_req_t                                     req_nxt,
    input lh_match_pkg::slot_wr_t                                     wr_r,
    input lh_match_pkg::slot_wr_t                                     wr_ram_r,
    input lh_match_pkg::rec_req_t                                     req_r,
    input logic                      [       lh_pkg::WINDOW-1:0][1:0] table_state,
    input lh_match_pkg::slot_wr_t                                     table_prev,
    input logic                      [lh_match_pkg::ENTRY_W-1:0]      ram_rd_data,
    input logic                      [     lh_pkg::TS_SUB_LAT:0]      record_valid,
    input lh_match_pkg::rec_kind_e   [     lh_pkg::TS_SUB_LAT:0]      record_kind
);

  import lh_pkg::*;
  import lh_match_pkg::*;

  localparam int REC_LATENCY = 4;

  logic started_r = 1'b0;
  logic checking;

  // The followed slot: a register with no reset and no load, so its value is free but fixed
  logic [WINDOW_W-1:0] slot_r;

  slot_state_e shadow_state_r;
  logic written_r;
  entry_t shadow_entry_r;
  entry_t ram_word_r;
  logic ram_read_r;
  entry_t ram_read_word_r;
  logic prev_en_r;
  slot_wr_t prev_wr_r;
  logic [REC_LATENCY-1:0] req_valid_r;
  logic [REC_LATENCY-1:0] req_pair_r;

  // Elapsed slot number and age-out time of the last two cycles
  logic [1:0][SLOT_W-1:0] slot_past_r;
  logic [1:0][31:0] age_past_r;
  logic [SLOT_W-1:0] visit_age;
  logic [SLOT_W-1:0] visit_threshold;

  logic wr_here;
  logic s2_here;
  slot_state_e expect_state;
  entry_t expect_entry;
  logic consumes;
  logic reports_entry;
  logic installs;
  logic reports_msg;
  int outcomes;

  always_ff @(posedge i_clk) begin
    slot_r <= slot_r;
  end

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

  always_ff @(posedge i_clk) begin
    slot_past_r <= {slot_past_r[0], i_elapsed.count[SLOT_LO+:SLOT_W]};
    age_past_r  <= {age_past_r[0], age_out_ns};
  end

  // A visit resolving now was started two cycles ago. The threshold is the age-out time in whole
  // slots, with every time from 2^21 - 1 ns up giving 2,047.
  assign visit_age = slot_past_r[1] - cur_entry.installed;
  assign visit_threshold = age_past_r[1] >= 32'd2_097_151 ? SLOT_W'(2047) : SLOT_W'(age_past_r[1] >> SLOT_LO);

  // Reference view of the followed slot, written where the table is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_table) begin
      shadow_state_r <= SLOT_EMPTY;
    end else if (wr_r.en && wr_r.idx == slot_r) begin
      shadow_state_r <= wr_r.state;
    end
    if (wr_r.en && wr_r.idx == slot_r) begin
      shadow_entry_r <= wr_r.entry;
    end
    if (!i_rst_n) begin
      written_r <= 1'b0;
    end else if (wr_r.en && wr_r.idx == slot_r) begin
      written_r <= 1'b1;
    end
  end

  // The SRAM word of the followed slot, and a read of it returning that word as it was before any
  // write in the same cycle
  always_ff @(posedge i_clk) begin
    if (wr_ram_r.en && wr_ram_r.idx == slot_r) begin
      ram_word_r <= wr_ram_r.entry;
    end
    ram_read_r      <= issue_valid && issue_idx == slot_r;
    ram_read_word_r <= ram_word_r;
  end

  always_comb begin
    if (started_r && ram_read_r) begin
      assume (entry_t'(ram_rd_data) == ram_read_word_r);
    end
  end

  // Write of the cycle before, and record requests on their way out
  always_ff @(posedge i_clk) begin
    prev_en_r <= i_rst_n && wr_r.en && !clear_table;
    prev_wr_r <= wr_r;
    if (!i_rst_n) begin
      req_valid_r <= '0;
      req_pair_r  <= '0;
    end else begin
      req_valid_r <= {req_valid_r[REC_LATENCY-2:0], req_r.kind != RK_NONE};
      req_pair_r  <= {req_pair_r[REC_LATENCY-2:0], req_r.kind == RK_PAIR};
    end
  end

  // What the operation now resolving must see
  assign wr_here = wr_r.en && wr_r.idx == slot_r;
  assign s2_here = s2_valid_r && s2_idx_r == slot_r;
  assign expect_state = wr_here ? wr_r.state : shadow_state_r;
  assign expect_entry = wr_here ? wr_r.entry : shadow_entry_r;

  // Outcomes of the operation now resolving
  assign consumes = do_pair || do_evict || do_retire;
  assign reports_entry = req_nxt.kind == RK_PAIR || req_nxt.kind == RK_SOLO_ENTRY;
  assign installs = do_install || do_evict;
  assign reports_msg = do_pair || do_late || do_dup;

  always_comb begin
    outcomes = int'(do_install) + int'(do_evict) + int'(do_pair) + int'(do_dup) + int'(do_late) +
        int'(do_retire);
  end

  // Invariants of the record stage
  for (genvar stage = 0; stage <= TS_SUB_LAT; stage++) begin : g_record
    always_comb begin
      if (checking) begin
        a_record_valid : assert (record_valid[stage] == req_valid_r[stage]);
        if (record_valid[stage]) begin
          a_record_kind : assert ((record_kind[stage] == RK_PAIR) == req_pair_r[stage]);
        end
      end
    end
  end

  always_comb begin
    if (checking) begin
      // Newest write at every distance
      if (s2_here) begin
        a_fwd_state : assert (cur_state == expect_state);
        if (expect_state != SLOT_EMPTY) begin
          a_fwd_entry : assert (cur_entry == expect_entry);
        end
      end

      // One outcome per operation, and each message either installed or reported, never both
      a_one_outcome : assert (outcomes <= 1);
      if (is_lookup) begin
        a_msg_once : assert (installs != reports_msg);
      end

      // A pending entry is reported exactly when the same operation replaces it, and nothing else
      // changes a pending slot
      if (s2_valid_r && cur_state == SLOT_PENDING) begin
        a_entry_once : assert (consumes == reports_entry);
        a_entry_replaced : assert (consumes == wr_nxt.en);
      end
      if (wr_nxt.en) begin
        a_write_state :
        assert (do_pair ? wr_nxt.state == SLOT_PAIRED :
                do_retire ? wr_nxt.state == SLOT_EMPTY : wr_nxt.state == SLOT_PENDING);
        a_write_slot : assert (wr_nxt.idx == s2_idx_r);
      end
      if (reports_entry) begin
        a_report_pending : assert (s2_valid_r && cur_state == SLOT_PENDING);
      end

      // Age-out on the elapsed count and the clamped age-out time of the visit's own cycle, whichever
      // write the entry came from, and the install slot of the cycle after the lookup
      if (is_scrub && cur_state == SLOT_PENDING) begin
        a_age_rule : assert (cur_aged == (visit_age > visit_threshold));
        a_retire_rule : assert (do_retire == (cur_aged || !in_window));
      end
      if (do_install || do_evict) begin
        a_install_slot : assert (wr_nxt.entry.installed == slot_past_r[0]);
      end

      // One record out per request, four cycles later, of the kind asked for
      a_rec_out : assert (o_rec_valid == req_valid_r[REC_LATENCY-1]);
      if (o_rec_valid) begin
        a_rec_kind :
        assert ((o_rec[3:0] == 4'(REC_PAIR)) == req_pair_r[REC_LATENCY-1] &&
                (o_rec[3:0] == 4'(REC_PAIR) || o_rec[3:0] == 4'(REC_SOLO)));
      end

      // Invariants of the table and its copies
      a_state_flops : assert (table_state[slot_r] == shadow_state_r);
      a_written : assert (shadow_state_r == SLOT_EMPTY || written_r);
      if (written_r) begin
        a_ram_word : assert (ram_word_r == shadow_entry_r);
      end
      a_ram_copy :
      assert (wr_ram_r.en == wr_r.en && (!wr_r.en || (wr_ram_r.idx == wr_r.idx &&
                                                     wr_ram_r.entry == wr_r.entry)));
      a_prev_en : assert (table_prev.en == prev_en_r);
      if (prev_en_r) begin
        a_prev_wr :
        assert (table_prev.idx == prev_wr_r.idx && table_prev.entry == prev_wr_r.entry &&
                            table_prev.state == prev_wr_r.state);
      end
      if (s2_here) begin
        a_s2_state : assert (s2_state_r == shadow_state_r);
        if (shadow_state_r != SLOT_EMPTY) begin
          a_s2_entry : assert (s2_entry_r == shadow_entry_r);
        end
      end
    end
  end

  // Reachability: forwarding from each distance, and the outcomes on the followed slot
  always_comb begin
    if (checking) begin
      c_fwd_write : cover (s2_here && wr_here && expect_state == SLOT_PENDING && do_pair);
      c_fwd_prev : cover (s2_here && !wr_here && prev_en_r && prev_wr_r.idx == slot_r && do_pair);
      c_from_ram :
      cover (s2_here && !wr_here && !(prev_en_r && prev_wr_r.idx == slot_r) &&
                          cur_state == SLOT_PENDING && do_pair);
      c_evict : cover (s2_here && do_evict);
      c_retire : cover (s2_here && do_retire);
      c_retire_aged : cover (s2_here && do_retire && in_window);
      c_kept_young :
      cover (s2_here && is_scrub && cur_state == SLOT_PENDING && !do_retire && visit_age != '0);
    end
  end

endmodule

bind lh_ab_match lh_ab_match_fv u_fv (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_elapsed   (i_elapsed),
    .age_out_ns  (i_cfg.age_out_ns),
    .o_rec_valid (o_rec_valid),
    .o_rec       (o_rec),
    .clear_table (clear_table),
    .issue_valid (issue_valid),
    .issue_idx   (issue_idx),
    .s2_valid_r  (s2_valid_r),
    .s2_idx_r    (s2_idx_r),
    .s2_state_r  (s2_state_r),
    .s2_entry_r  (s2_entry_r),
    .cur_state   (cur_state),
    .cur_entry   (cur_entry),
    .is_lookup   (is_lookup),
    .is_scrub    (is_scrub),
    .cur_aged    (cur_aged),
    .in_window   (in_window),
    .do_install  (do_install),
    .do_evict    (do_evict),
    .do_pair     (do_pair),
    .do_dup      (do_dup),
    .do_late     (do_late),
    .do_retire   (do_retire),
    .wr_nxt      (wr_nxt),
    .req_nxt     (req_nxt),
    .wr_r        (wr_r),
    .wr_ram_r    (wr_ram_r),
    .req_r       (req_r),
    .table_state (u_table.state_r),
    .table_prev  (u_table.wr_prev_r),
    .ram_rd_data (u_table.ram_rd_data),
    .record_valid(u_record.valid_r),
    .record_kind (u_record.kind_r)
);
