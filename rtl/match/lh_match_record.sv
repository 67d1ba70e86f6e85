// Record stage of the A/B matcher: builds pair and one-sided records from resolved operations.
// The first stage rebuilds a table entry's full seconds from the bus seconds and forms the subns part
// of the skew, the next two take the rest of the skew through the shared timestamp subtractor, and the
// last packs the record and the histogram sample into the output registers. Alongside, a table entry
// installed before the elapsed slot of the last step or set loses its exactness, which catches the 4-bit
// epoch coming round again. One installed in that slot loses it only when the step or set before the
// last fell in the same slot, since only then can 16 of them lie between the install and the last one.
module lh_match_record
  import lh_pkg::*;
  import lh_match_pkg::*;
#(
    parameter int FEED = 0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic      [47:0] i_sec,
    input  logic      [ 3:0] i_epoch,
    // The slot arithmetic drops the count's low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  elapsed_t         i_elapsed,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rec_req_t         i_req,
    output logic             o_rec_valid,
    output rec_t             o_rec,
    output logic             o_smp_valid,
    output hist_smp_t        o_smp,
    output logic             o_stamp_invalid,
    output logic      [ 3:0] o_inflight
);

  localparam logic [3:0] SOURCE = 4'(FEED);
  localparam int SKEW_DELAY = TS_SUB_LAT;
  localparam int MARK_LOW_W = 27;
  localparam int MARK_HI_W = ELAPSED_W - SLOT_LO - MARK_LOW_W;

  // Stage three: views of the entry and the incoming message
  logic      [  SEC_LO_W-1:0]             sec_back;
  logic                                   sec_ahead;
  rec_msg_t                               entry_view;
  rec_msg_t                               msg_view;
  rec_msg_t                               first_view;
  rec_msg_t                               second_view;
  logic                                   req_valid;
  logic                                   req_pair;
  logic                                   entry_is_a;
  logic                                   view_borrow;
  logic      [   SUBNS_W-1:0]             view_subns;

  // Entry against the last step or set
  logic      [    SLOT_W-1:0]             entry_age;
  logic                                   entry_first;
  logic                                   entry_second;
  logic      [  MARK_LOW_W:0]             mark_low;
  logic      [ MARK_HI_W-1:0]             mark_high;
  logic      [           1:0][SLOT_W-1:0] entry_age_r;
  logic      [           1:0]             entry_first_r;
  logic      [           1:0]             entry_second_r;
  logic      [           1:0]             mark_valid_r;
  logic      [  MARK_LOW_W:0]             mark_low_r;
  logic      [ MARK_HI_W-1:0]             count_high_r;
  logic      [ MARK_HI_W-1:0]             mark_high_r;
  logic                                   mark_near_r;
  logic      [    SLOT_W-1:0]             mark_age_r;
  logic                                   last_valid_r;
  logic      [ ELAPSED_W-1:0]             last_mark_r;
  logic                                   mark_new;
  logic                                   mark_new_r;
  logic                                   mark_was_valid_r;
  logic                                   mark_same_slot_r;
  logic                                   mark_crowded_r;
  logic                                   entry_before_mark;
  logic      [  SKEW_DELAY:2]             first_old_r;
  logic      [  SKEW_DELAY:2]             second_old_r;
  logic                                   first_exact;
  logic                                   second_exact;

  // Stage four onwards
  logic      [  SKEW_DELAY:0]             valid_r;
  rec_kind_e [  SKEW_DELAY:0]             kind_r;
  logic      [  SKEW_DELAY:0][       3:0] reason_r;
  rec_msg_t  [  SKEW_DELAY:0]             first_r;
  rec_msg_t  [  SKEW_DELAY:0]             second_r;
  line_e     [  SKEW_DELAY:0]             closer_r;
  logic      [SKEW_DELAY-1:0]             b_later_r;
  logic                                   b_later;
  logic                                   skew_borrow_r;
  logic      [   SUBNS_W-1:0]             skew_subns_r      [SKEW_DELAY+1];

  // Skew
  ts_t                                    sub_second;
  ts_t                                    sub_first;
  logic                                   skew_valid_out;
  // The subns part of the subtract is replaced by the one formed a stage earlier
  /* verilator lint_off UNUSEDSIGNAL */
  ival_t                                  skew_sub_ival;
  /* verilator lint_on UNUSEDSIGNAL */
  ival_t                                  skew_ival;
  logic                                   skew_err;
  rival_t                                 skew;

  // Record packing
  rec_msg_t                               first;
  // The second message's stamp and sequence are used only by the skew stage, so the
  // delay flops behind them are left for synthesis to remove
  /* verilator lint_off UNUSEDSIGNAL */
  rec_msg_t                               second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   is_pair;
  logic                                   stamp_valid;
  logic                                   skew_ok;
  logic      [          15:0]             flags;
  rec_hdr_t                               hdr;
  rec_pair_t                              pair_rec;
  rec_solo_t                              solo_rec;
  hist_smp_t                              smp;

  // Output registers
  logic                                   rec_valid_r;
  rec_t                                   rec_r;
  logic                                   smp_valid_r;
  hist_smp_t                              smp_r;
  logic                                   stamp_invalid_r;
  logic      [           1:0]             sent_r;

  // Rebuild the entry's seconds from the bus. A stamp can be up to a second ahead of the bus when the
  // byte time or receive latency is set off the wire's, so the window runs from 254 s back to 1 s ahead.
  assign sec_back = i_sec[SEC_LO_W-1:0] - i_req.entry.sec_lo;
  assign sec_ahead = &sec_back;

  always_comb begin
    entry_view.line        = i_req.entry.line;
    entry_view.seq         = {i_req.entry.seq_hi, i_req.idx};
    entry_view.stamp.sec   = sec_ahead ? i_sec + 48'd1 : i_sec - 48'(sec_back);
    entry_view.stamp.ns    = 32'(i_req.entry.ns);
    entry_view.stamp.subns = i_req.entry.subns;
    entry_view.epoch       = i_req.entry.epoch;
    entry_view.latency     = i_req.entry.latency;
    entry_view.lat_valid   = i_req.entry.lat_valid;
    entry_view.winner      = i_req.entry.winner;
    entry_view.flags       = i_req.entry.flags;
    entry_view.exact       = (i_req.entry.epoch == i_epoch);

    msg_view.line          = i_req.msg.line;
    msg_view.seq           = i_req.msg.seq;
    msg_view.stamp         = i_req.msg.stamp;
    msg_view.epoch         = i_req.msg.epoch;
    msg_view.latency       = i_req.msg.latency;
    msg_view.lat_valid     = i_req.msg.lat_valid;
    msg_view.winner        = i_req.msg.winner;
    msg_view.flags         = i_req.msg.flags;
    msg_view.exact         = 1'b1;
  end

  // A pair keeps line A first; a one-sided record keeps its message first
  assign req_valid  = (i_req.kind != RK_NONE);
  assign req_pair   = (i_req.kind == RK_PAIR);
  assign entry_is_a = (i_req.entry.line == LINE_A);

  always_comb begin
    if (i_req.kind == RK_SOLO_ENTRY || (req_pair && entry_is_a)) begin
      first_view  = entry_view;
      second_view = msg_view;
    end else begin
      first_view  = msg_view;
      second_view = entry_view;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= req_valid;
    end
  end

  // Ages in slots against the last step or set. The full-width mark age takes two stages, low half
  // first, and the compare with the entry's age a third, which the record reaches in its last stage.
  assign entry_age = i_elapsed.count[SLOT_LO+:SLOT_W] - i_req.entry.installed;
  assign entry_first = i_req.kind == RK_SOLO_ENTRY || (req_pair && entry_is_a);
  assign entry_second = req_pair && !entry_is_a;
  assign mark_low = {1'b0, i_elapsed.count[SLOT_LO+:MARK_LOW_W]} -
      {1'b0, i_elapsed.mark[SLOT_LO+:MARK_LOW_W]};

  always_ff @(posedge i_clk) begin
    entry_age_r[0]    <= entry_age;
    entry_first_r[0]  <= entry_first;
    entry_second_r[0] <= entry_second;
    mark_valid_r[0]   <= i_elapsed.mark_valid;
    mark_low_r        <= mark_low;
    count_high_r      <= i_elapsed.count[ELAPSED_W-1-:MARK_HI_W];
    mark_high_r       <= i_elapsed.mark[ELAPSED_W-1-:MARK_HI_W];
  end

  assign mark_high = count_high_r - mark_high_r - MARK_HI_W'(mark_low_r[MARK_LOW_W]);

  always_ff @(posedge i_clk) begin
    entry_age_r[1]    <= entry_age_r[0];
    entry_first_r[1]  <= entry_first_r[0];
    entry_second_r[1] <= entry_second_r[0];
    mark_valid_r[1]   <= mark_valid_r[0];
    mark_near_r       <= (mark_high == '0) && (mark_low_r[MARK_LOW_W-1:SLOT_W] == '0);
    mark_age_r        <= mark_low_r[SLOT_W-1:0];
  end

  // Slot of the step or set before the last. A new mark is seen by its change, or by mark_valid
  // rising. Its full-width slot compare with the mark before it takes one stage and the crowded flag
  // a second, so the flag lines up with the mark age above.
  assign mark_new = i_elapsed.mark_valid && (!last_valid_r || i_elapsed.mark != last_mark_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
      mark_new_r   <= 1'b0;
    end else begin
      last_valid_r <= i_elapsed.mark_valid;
      mark_new_r   <= mark_new;
    end
  end

  always_ff @(posedge i_clk) begin
    last_mark_r      <= i_elapsed.mark;
    mark_was_valid_r <= last_valid_r;
    mark_same_slot_r <= i_elapsed.mark[ELAPSED_W-1:SLOT_LO] == last_mark_r[ELAPSED_W-1:SLOT_LO];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_crowded_r <= 1'b0;
    end else if (mark_new_r) begin
      mark_crowded_r <= mark_was_valid_r && mark_same_slot_r;
    end
  end

  assign entry_before_mark = mark_valid_r[1] && mark_near_r &&
      (entry_age_r[1] > mark_age_r || (entry_age_r[1] == mark_age_r && mark_crowded_r));

  always_ff @(posedge i_clk) begin
    first_old_r[2]  <= entry_before_mark && entry_first_r[1];
    second_old_r[2] <= entry_before_mark && entry_second_r[1];
  end

  for (genvar stage = 3; stage <= SKEW_DELAY; stage++) begin : g_old
    always_ff @(posedge i_clk) begin
      first_old_r[stage]  <= first_old_r[stage-1];
      second_old_r[stage] <= second_old_r[stage-1];
    end
  end

  // Subns part of the skew and its borrow
  assign view_borrow = second_view.stamp.subns < first_view.stamp.subns;
  assign view_subns  = second_view.stamp.subns - first_view.stamp.subns;

  always_ff @(posedge i_clk) begin
    kind_r[0]       <= i_req.kind;
    reason_r[0]     <= i_req.reason;
    first_r[0]      <= first_view;
    second_r[0]     <= second_view;
    closer_r[0]     <= i_req.msg.line;
    skew_borrow_r   <= view_borrow;
    skew_subns_r[0] <= view_subns;
  end

  // Stage four: skew of B against A. Fed with the stamps' own subns, the subtractor would chain the
  // subns borrow into its ns difference, which does not fit the cycle. Its subns inputs are set so that
  // the borrow is the registered one (0 - 1 borrows, 1 - 1 does not), and its subns result is replaced
  // by the difference formed in stage three.
  assign b_later = second_r[0].stamp.sec > first_r[0].stamp.sec;
  assign sub_second = {second_r[0].stamp.sec, second_r[0].stamp.ns, SUBNS_W'(!skew_borrow_r)};
  assign sub_first = {first_r[0].stamp.sec, first_r[0].stamp.ns, SUBNS_W'(1)};

  lh_ts_sub u_skew (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[0] && kind_r[0] == RK_PAIR),
      .i_a    (sub_second),
      .i_b    (sub_first),
      .o_valid(skew_valid_out),
      .o_ival (skew_sub_ival),
      .o_err  (skew_err)
  );

  assign skew_ival = {skew_sub_ival[$bits(ival_t)-1:SUBNS_W], skew_subns_r[SKEW_DELAY]};

  always_ff @(posedge i_clk) begin
    b_later_r <= {b_later_r[SKEW_DELAY-2:0], b_later};
  end

  for (genvar stage = 1; stage <= SKEW_DELAY; stage++) begin : g_delay
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[stage] <= 1'b0;
      end else begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end

    always_ff @(posedge i_clk) begin
      kind_r[stage]       <= kind_r[stage-1];
      reason_r[stage]     <= reason_r[stage-1];
      first_r[stage]      <= first_r[stage-1];
      second_r[stage]     <= second_r[stage-1];
      closer_r[stage]     <= closer_r[stage-1];
      skew_subns_r[stage] <= skew_subns_r[stage-1];
    end
  end

  // Skew beyond the subtractor's range saturates toward the later line
  always_comb begin
    if (skew_err) begin
      skew = b_later_r[SKEW_DELAY-1] ? 32'sh7fff_ffff : 32'sh8000_0000;
    end else begin
      skew = ival_to_rival(skew_ival);
    end
  end

  // Last stage: flags, record and sample
  assign first = first_r[SKEW_DELAY];
  assign second = second_r[SKEW_DELAY];
  assign is_pair = (kind_r[SKEW_DELAY] == RK_PAIR);
  assign first_exact = first.exact && !first_old_r[SKEW_DELAY];
  assign second_exact = second.exact && !second_old_r[SKEW_DELAY];

  // Only a table stamp can lose exactness, and a pair keeps A's stamp valid whenever A is exact
  always_comb begin
    flags = '0;
    if (is_pair) begin
      stamp_valid = first_exact;
      skew_ok = first_exact && second_exact && (first.epoch == second.epoch) && (first.flags == '0) &&
          (second.flags == '0);
      flags[RF_STAMP_VALID] = stamp_valid;
      flags[RF_SKEW_VALID] = skew_ok;
      flags[RF_LAT_A_VALID] = first.lat_valid;
      flags[RF_LAT_B_VALID] = second.lat_valid;
      flags[RF_WIN_A] = first.winner;
      flags[RF_WIN_B] = second.winner;
      flags[RF_LINE_B] = (closer_r[SKEW_DELAY] == LINE_B);
      flags[RF_FLAGS_A+:3] = first.flags;
      flags[RF_FLAGS_B+:3] = second.flags;
    end else begin
      stamp_valid = first_exact;
      skew_ok = 1'b0;
      flags[RF_STAMP_VALID] = stamp_valid;
      flags[RF_LINE_B] = (first.line == LINE_B);
      flags[RF_LAT_A_VALID] = first.lat_valid;
      if (first.line == LINE_A) begin
        flags[RF_WIN_A] = first.winner;
        flags[RF_FLAGS_A+:3] = first.flags;
      end else begin
        flags[RF_WIN_B] = first.winner;
        flags[RF_FLAGS_B+:3] = first.flags;
      end
    end
  end

  always_comb begin
    hdr.flags            = flags;
    hdr.reason           = is_pair ? 4'(REASON_NONE) : reason_r[SKEW_DELAY];
    hdr.epoch            = first.epoch;
    hdr.source           = SOURCE;
    hdr.rtype            = is_pair ? REC_PAIR : REC_SOLO;

    pair_rec.hdr         = hdr;
    pair_rec.seq         = first.seq;
    pair_rec.stamp_a     = ts_to_rec(first.stamp);
    pair_rec.skew        = skew;
    pair_rec.lat_a       = first.latency;
    pair_rec.lat_b       = second.latency;

    solo_rec.hdr         = hdr;
    solo_rec.seq         = first.seq;
    solo_rec.stamp       = ts_to_rec(first.stamp);
    solo_rec.reserved_w5 = '0;
    solo_rec.latency     = first.latency;
    solo_rec.reserved_w7 = '0;
  end

  // Winner's latency, line A first when both claim it
  always_comb begin
    smp.skew_valid = is_pair && skew_ok;
    smp.skew = smp.skew_valid ? skew : '0;
    smp.lat_valid = 1'b0;
    smp.latency = '0;
    if (first.winner && first.lat_valid) begin
      smp.lat_valid = 1'b1;
      smp.latency   = first.latency;
    end else if (!first.winner && is_pair && second.winner && second.lat_valid) begin
      smp.lat_valid = 1'b1;
      smp.latency   = second.latency;
    end
  end

  // Output registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r     <= 1'b0;
      smp_valid_r     <= 1'b0;
      stamp_invalid_r <= 1'b0;
      sent_r          <= '0;
    end else begin
      rec_valid_r     <= valid_r[SKEW_DELAY];
      smp_valid_r     <= valid_r[SKEW_DELAY] && (smp.lat_valid || smp.skew_valid);
      stamp_invalid_r <= valid_r[SKEW_DELAY] && !stamp_valid;
      sent_r          <= {sent_r[0], rec_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r <= is_pair ? rec_t'(pair_rec) : rec_t'(solo_rec);
    smp_r <= smp;
  end

  assign o_rec_valid     = rec_valid_r;
  assign o_rec           = rec_r;
  assign o_smp_valid     = smp_valid_r;
  assign o_smp           = smp_r;
  assign o_stamp_invalid = stamp_invalid_r;

  // Records held here or sent too recently to show in the record writer's level
  always_comb begin
    o_inflight = 4'(req_valid) + 4'(rec_valid_r) + 4'(sent_r[0]) + 4'(sent_r[1]);
    for (int stage = 0; stage <= SKEW_DELAY; stage++) begin
      o_inflight = o_inflight + 4'(valid_r[stage]);
    end
  end

`ifndef SYNTHESIS
  // A time in 2^-16 ns, wide enough for any seconds value
  function automatic logic signed [127:0] ts_units(input ts_t time_value);
    return ((128'(time_value.sec) * 128'(NS_PER_SEC) + 128'(time_value.ns)) << SUBNS_W) +
        128'(time_value.subns);
  endfunction

  // The skew with the split subns equals the plain difference of the stamps
  a_skew_exact :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) skew_valid_out && !skew_err |->
      skew_ival == ival_t'(ts_units(
      second.stamp
  ) - ts_units(
      first.stamp
  )));

  // The subtractor keeps pace with the record pipeline
  a_skew_aligned :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      skew_valid_out == (valid_r[SKEW_DELAY] && kind_r[SKEW_DELAY] == RK_PAIR));

  // Only pair and one-sided records leave the matcher
  a_rec_type :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_rec_valid |-> o_rec[3:0] == REC_PAIR || o_rec[3:0] == REC_SOLO);

  // One-sided records carry a reason, pairs none
  a_rec_reason :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_rec_valid |-> (o_rec[3:0] == REC_PAIR) == (o_rec[15:12] == REASON_NONE));

  // Samples only with records
  a_smp_with_rec :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_smp_valid |-> o_rec_valid);
`endif

endmodule
