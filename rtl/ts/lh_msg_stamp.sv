// Message stamper of one event lane.
// An accepted event reads its frame's SOF entry and reduces the partial products of its end offset
// times the byte time to two words, the next cycle adds them, and the two adder stages add the offset
// to the SOF time, so the stamp leaves exactly four cycles after acceptance. Two more stages take the
// decision latency from the bus time of the acceptance cycle, and the stamped message enters the
// 16-entry lane FIFO. Ready reserves a FIFO entry for every event in flight, so an accepted event
// always finds room.
module lh_msg_stamp
  import lh_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  tod_bus_t                   i_tod,
    input  logic       [         31:0] i_byte_time,
    input  stamp_cfg_t                 i_cfg,
    input  logic                       i_evt_valid,
    output logic                       o_evt_ready,
    input  evt_t                       i_evt,
    output logic                       o_sof_rd_en,
    output logic       [SOF_IDX_W-1:0] o_sof_rd_idx,
    input  sof_entry_t                 i_sof_rd_data,
    input  logic                       i_sof_rd_valid,
    output logic                       o_stamp_valid,
    output stamp_t                     o_stamp,
    output logic                       o_msg_valid,
    input  logic                       i_msg_ready,
    output smsg_t                      o_msg,
    output stamp_sts_t                 o_sts
);

  localparam int BYTE_TIME_W = 32;
  localparam int PROD_W = OFFSET_W + BYTE_TIME_W + 1;
  localparam int ROUND_SHIFT = 8;
  localparam int IVAL_W = 64;
  localparam int LEVEL_W = $clog2(LANE_FIFO_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] FIFO_FULL = LEVEL_W'(LANE_FIFO_DEPTH);
  localparam logic [PROD_W-1:0] ROUND_HALF = PROD_W'(128);
  localparam int DIGIT_W = 3;
  localparam int DIGITS = (OFFSET_W + DIGIT_W - 1) / DIGIT_W;
  localparam int MULTIPLE_W = BYTE_TIME_W + DIGIT_W;
  localparam int SAVE_ADDERS = 4;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             feed;
    logic [SEQ_W-1:0] seq;
    logic             winner;
    line_e            line;
    ts_t              decision;
    logic [3:0]       decision_epoch;
  } side_t;

  typedef struct packed {
    side_t        side;
    logic [3:0]   sof_epoch;
    stamp_flags_t flags;
  } flagged_t;

  // Local copy of the time bus and byte time. The second edge and step marks are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  tod_bus_t                          tod_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              tod_live_r;
  logic         [   BYTE_TIME_W-1:0] byte_time_in_r;
  logic         [   BYTE_TIME_W-1:0] byte_time_r;
  logic         [    MULTIPLE_W-1:0] byte_time_3_r;
  logic         [    MULTIPLE_W-1:0] byte_time_5_r;
  logic         [    MULTIPLE_W-1:0] byte_time_7_r;

  // Acceptance and FIFO reservation
  logic                              accept;
  logic                              pop;
  logic         [       LEVEL_W-1:0] used_r;

  // Stage 1: SOF read
  side_t                             accept_side;

  // Stage 2: offset multiply, entry checked
  logic                              read_valid_r;
  side_t                             read_side_r;
  logic         [DIGITS*DIGIT_W-1:0] offset_digits;
  logic         [    MULTIPLE_W-1:0] digit_multiple       [     DIGITS];
  logic         [        PROD_W-1:0] partial              [     DIGITS];
  logic         [        PROD_W-1:0] save_sum             [SAVE_ADDERS];
  logic         [        PROD_W-1:0] save_carry           [SAVE_ADDERS];
  logic         [        PROD_W-1:0] read_sum_r;
  logic         [        PROD_W-1:0] read_carry_r;
  // The low bits of the product are rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [        PROD_W-1:0] offset_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              tag_match;
  stamp_flags_t                      read_flags;

  // Stage 3: adder input
  logic                              sum_valid_r;
  flagged_t                          sum_info_r;
  ts_t                               sum_sof_time_r;
  ival_t                             sum_offset_r;

  // Stages 4 and 5: beside the adder
  flagged_t                          add_info_1_r;
  flagged_t                          add_info_2_r;
  logic         [       SUBNS_W-1:0] sum_stamp_subns;
  logic         [       SUBNS_W-1:0] add_stamp_subns_r;
  logic                              add_subns_borrow_1_r;
  logic                              add_subns_borrow_2_r;
  logic         [       SUBNS_W-1:0] add_subns_diff_1_r;
  logic         [       SUBNS_W-1:0] add_subns_diff_2_r;
  ts_t                               sub_decision;
  ts_t                               sub_stamp;
  logic                              stamp_valid;
  ts_t                               stamp_time;
  logic                              stamp_err;

  // Stages 6 and 7: decision latency
  flagged_t                          lat_info_1_r;
  flagged_t                          lat_info_2_r;
  ts_t                               lat_stamp_1_r;
  ts_t                               lat_stamp_2_r;
  logic                              lat_done;
  // The subns part of the subtract is replaced by the one formed beside the adder
  /* verilator lint_off UNUSEDSIGNAL */
  ival_t                             lat_sub_interval;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [       SUBNS_W-1:0] lat_subns_1_r;
  logic         [       SUBNS_W-1:0] lat_subns_2_r;
  ival_t                             lat_interval;
  logic                              lat_err;
  logic                              lat_valid;
  smsg_t                             push_msg;
  logic                              fifo_ready;
  logic         [       LEVEL_W-1:0] fifo_level;

  // Counters
  logic         [         CNT_W-1:0] cnt_events_r;
  logic         [         CNT_W-1:0] cnt_stale_r;
  logic         [         CNT_W-1:0] cnt_sof_bad_r;
  logic         [         CNT_W-1:0] cnt_epoch_r;
  logic                              evt_flag_r;

  always_ff @(posedge i_clk) begin
    tod_r <= i_tod;
    byte_time_in_r <= i_byte_time;
    byte_time_r <= byte_time_in_r;
    byte_time_3_r <= MULTIPLE_W'(byte_time_in_r) + MULTIPLE_W'({byte_time_in_r, 1'b0});
    byte_time_5_r <= MULTIPLE_W'(byte_time_in_r) + MULTIPLE_W'({byte_time_in_r, 2'b0});
    byte_time_7_r <= MULTIPLE_W'({byte_time_in_r, 3'b0}) - MULTIPLE_W'(byte_time_in_r);
  end

  // The bus copy still holds the time from before a reset in the cycle after it, so that cycle
  // takes time 0 in epoch 0 instead, as the reset bus would give.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_live_r <= 1'b0;
    end else begin
      tod_live_r <= 1'b1;
    end
  end

  // Ready while the FIFO can take every event in flight and one more
  assign o_evt_ready = i_rst_n && (used_r != FIFO_FULL);
  assign accept = i_evt_valid && o_evt_ready;
  assign pop = o_msg_valid && i_msg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else if (accept && !pop) begin
      used_r <= used_r + 1'b1;
    end else if (pop && !accept) begin
      used_r <= used_r - 1'b1;
    end
  end

  // Stage 1
  assign o_sof_rd_en = accept;
  assign o_sof_rd_idx = i_evt.tag[SOF_IDX_W-1:0];

  assign accept_side.tag = i_evt.tag;
  assign accept_side.feed = i_evt.feed;
  assign accept_side.seq = i_evt.seq;
  assign accept_side.winner = i_evt.winner;
  assign accept_side.line = i_cfg.line;
  assign accept_side.decision = tod_live_r ? tod_r.now : '0;
  assign accept_side.decision_epoch = tod_live_r ? tod_r.epoch : '0;

  // Byte time multiples for the radix-8 digits of the end offset
  function automatic logic [MULTIPLE_W-1:0] byte_time_multiple(input logic [DIGIT_W-1:0] digit);
    case (digit)
      3'd0: return '0;
      3'd1: return MULTIPLE_W'(byte_time_r);
      3'd2: return MULTIPLE_W'({byte_time_r, 1'b0});
      3'd3: return byte_time_3_r;
      3'd4: return MULTIPLE_W'({byte_time_r, 2'b0});
      3'd5: return byte_time_5_r;
      3'd6: return {byte_time_3_r[MULTIPLE_W-2:0], 1'b0};
      default: return byte_time_7_r;
    endcase
  endfunction

  assign offset_digits = (DIGITS * DIGIT_W)'(i_evt.end_off);

  // Stage 1 registers load in every cycle, and read_valid_r marks an accepted event. The end
  // offset arrives late in the cycle, so here it picks its partial products, and three levels of
  // carry-save adders bring them and the rounding bias down to a sum and a carry word. That leaves
  // stage 2 one plain add.
  function automatic logic [PROD_W-1:0] majority(
      input logic [PROD_W-1:0] a, input logic [PROD_W-1:0] b, input logic [PROD_W-1:0] c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // The multiples are read inside the function, so its calls sit in a process that follows them
  always_comb begin
    for (int index = 0; index < DIGITS; index++) begin
      digit_multiple[index] = byte_time_multiple(offset_digits[index*DIGIT_W+:DIGIT_W]);
    end
  end

  for (genvar index = 0; index < DIGITS; index++) begin : g_partial
    assign partial[index] = PROD_W'(digit_multiple[index]) << (index * DIGIT_W);
  end

  // Carry-save tree: 0 and 1 take the five products and the bias, 2 and 3 reduce the four words to two
  assign save_sum[0]   = partial[0] ^ partial[1] ^ partial[2];
  assign save_carry[0] = majority(partial[0], partial[1], partial[2]) << 1;
  assign save_sum[1]   = partial[3] ^ partial[4] ^ ROUND_HALF;
  assign save_carry[1] = majority(partial[3], partial[4], ROUND_HALF) << 1;
  assign save_sum[2]   = save_sum[0] ^ save_carry[0] ^ save_sum[1];
  assign save_carry[2] = majority(save_sum[0], save_carry[0], save_sum[1]) << 1;
  assign save_sum[3]   = save_sum[2] ^ save_carry[2] ^ save_carry[1];
  assign save_carry[3] = majority(save_sum[2], save_carry[2], save_carry[1]) << 1;

  always_ff @(posedge i_clk) begin
    read_side_r  <= accept_side;
    read_sum_r   <= save_sum[SAVE_ADDERS-1];
    read_carry_r <= save_carry[SAVE_ADDERS-1];
  end

  // Stage 2: the product, whose top carry out is dropped because the product fits
  assign offset_product = read_sum_r + read_carry_r;

  // An invalid entry gives sof_bad alone, and a valid entry of another frame gives stale alone,
  // because the rest of such an entry says nothing about this event's frame.
  assign tag_match = (i_sof_rd_data.tag_hi == read_side_r.tag[TAG_W-1:SOF_IDX_W]);
  assign read_flags.sof_bad = !i_sof_rd_valid || (tag_match && !i_sof_rd_data.ok);
  assign read_flags.stale = i_sof_rd_valid && !tag_match;
  assign read_flags.epoch_cross = i_sof_rd_valid && tag_match &&
      (i_sof_rd_data.epoch != read_side_r.decision_epoch);

  // An invalid entry reads as time 0 in the decision epoch. The RAM holds whatever it held at power-up,
  // and its epoch would otherwise reach the records.
  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      sum_info_r.side <= read_side_r;
      sum_info_r.sof_epoch <= i_sof_rd_valid ? i_sof_rd_data.epoch : read_side_r.decision_epoch;
      sum_info_r.flags <= read_flags;
      sum_sof_time_r <= i_sof_rd_valid ? i_sof_rd_data.sof : '0;
      sum_offset_r <= IVAL_W'(offset_product[PROD_W-1:ROUND_SHIFT]);
    end
  end

  // Stages 3 to 5: SOF time plus offset
  lh_ts_add u_stamp_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sum_valid_r),
      .i_ts   (sum_sof_time_r),
      .i_ival (sum_offset_r),
      .o_valid(stamp_valid),
      .o_ts   (stamp_time),
      .o_err  (stamp_err)
  );

  // The stamp's subns is the SOF subns plus the low offset bits, whatever the carry into ns. We form it and
  // its borrow against the decision time beside the adder, a cycle ahead of the stamp.
  assign sum_stamp_subns = sum_sof_time_r.subns + sum_offset_r[SUBNS_W-1:0];

  always_ff @(posedge i_clk) begin
    add_info_1_r         <= sum_info_r;
    add_info_2_r         <= add_info_1_r;
    add_stamp_subns_r    <= sum_stamp_subns;
    add_subns_borrow_1_r <= sum_info_r.side.decision.subns < sum_stamp_subns;
    add_subns_borrow_2_r <= add_subns_borrow_1_r;
    add_subns_diff_1_r   <= sum_info_r.side.decision.subns - sum_stamp_subns;
    add_subns_diff_2_r   <= add_subns_diff_1_r;
  end

  assign o_stamp_valid = stamp_valid && i_rst_n;
  assign o_stamp.tag = add_info_2_r.side.tag;
  assign o_stamp.seq = add_info_2_r.side.seq;
  assign o_stamp.stamp = stamp_time;
  assign o_stamp.epoch = add_info_2_r.sof_epoch;
  assign o_stamp.flags = add_info_2_r.flags;

  // Stages 6 and 7: decision time minus stamp. The stamp comes straight from the adder's register, so the
  // subtract would chain the subns borrow into the ns difference. Instead its subns inputs are set so that
  // the borrow is the one registered above (0 - 1 borrows, 1 - 1 does not), and its subns result is
  // replaced by the difference formed beside the adder. Seconds and ns go in unchanged.
  assign sub_decision = {
    add_info_2_r.side.decision.sec, add_info_2_r.side.decision.ns, SUBNS_W'(!add_subns_borrow_2_r)
  };
  assign sub_stamp = {stamp_time.sec, stamp_time.ns, SUBNS_W'(1)};

  lh_ts_sub u_latency_sub (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stamp_valid),
      .i_a    (sub_decision),
      .i_b    (sub_stamp),
      .o_valid(lat_done),
      .o_ival (lat_sub_interval),
      .o_err  (lat_err)
  );

  assign lat_interval = {lat_sub_interval[IVAL_W-1:SUBNS_W], lat_subns_2_r};

  always_ff @(posedge i_clk) begin
    lat_info_1_r  <= add_info_2_r;
    lat_info_2_r  <= lat_info_1_r;
    lat_stamp_1_r <= stamp_time;
    lat_stamp_2_r <= lat_stamp_1_r;
    lat_subns_1_r <= add_subns_diff_2_r;
    lat_subns_2_r <= lat_subns_1_r;
  end

  // Pipeline valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
    end else begin
      read_valid_r <= accept;
      sum_valid_r  <= read_valid_r;
    end
  end

  // Lane FIFO
  assign lat_valid = (lat_info_2_r.flags == '0) && !lat_err;

  assign push_msg.feed = lat_info_2_r.side.feed;
  assign push_msg.line = lat_info_2_r.side.line;
  assign push_msg.seq = lat_info_2_r.side.seq;
  assign push_msg.stamp = lat_stamp_2_r;
  assign push_msg.epoch = lat_info_2_r.sof_epoch;
  assign push_msg.latency = lat_valid ? ival_to_rlat(lat_interval) : '0;
  assign push_msg.lat_valid = lat_valid;
  assign push_msg.winner = lat_info_2_r.side.winner;
  assign push_msg.flags = lat_info_2_r.flags;

  lh_fifo #(
      .WIDTH($bits(smsg_t)),
      .DEPTH(LANE_FIFO_DEPTH)
  ) u_lane_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lat_done),
      .o_ready(fifo_ready),
      .i_data (push_msg),
      .o_valid(o_msg_valid),
      .i_ready(i_msg_ready),
      .o_data (o_msg),
      .o_count(fifo_level)
  );

  // Counters, counted as the stamp leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_events_r <= '0;
      cnt_stale_r <= '0;
      cnt_sof_bad_r <= '0;
      cnt_epoch_r <= '0;
      evt_flag_r <= 1'b0;
    end else begin
      if (stamp_valid) begin
        cnt_events_r <= cnt_events_r + 1'b1;
      end
      if (stamp_valid && o_stamp.flags.stale) begin
        cnt_stale_r <= cnt_stale_r + 1'b1;
      end
      if (stamp_valid && o_stamp.flags.sof_bad) begin
        cnt_sof_bad_r <= cnt_sof_bad_r + 1'b1;
      end
      if (stamp_valid && o_stamp.flags.epoch_cross) begin
        cnt_epoch_r <= cnt_epoch_r + 1'b1;
      end
      evt_flag_r <= stamp_valid && (o_stamp.flags != '0);
    end
  end

  assign o_sts.fifo_level = fifo_level;
  assign o_sts.cnt_events = cnt_events_r;
  assign o_sts.cnt_stale = cnt_stale_r;
  assign o_sts.cnt_sof_bad = cnt_sof_bad_r;
  assign o_sts.cnt_epoch = cnt_epoch_r;
  assign o_sts.evt_flag = evt_flag_r;

`ifndef SYNTHESIS
  logic               add_busy_r;
  logic               sub_busy_r;
  logic [LEVEL_W-1:0] in_flight;

  // Events inside the two adders
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_busy_r <= 1'b0;
      sub_busy_r <= 1'b0;
    end else begin
      add_busy_r <= sum_valid_r;
      sub_busy_r <= stamp_valid;
    end
  end

  assign in_flight = LEVEL_W'(read_valid_r) + LEVEL_W'(sum_valid_r) + LEVEL_W'(add_busy_r)
      + LEVEL_W'(stamp_valid) + LEVEL_W'(sub_busy_r) + LEVEL_W'(lat_done);

  if (TS_ADD_LAT != 2 || TS_SUB_LAT != 2 || STAMP_LATENCY != 4) begin : g_bad_latency
    $error("lh_msg_stamp expects two-cycle time adders and a four-cycle stamp");
  end

  // No transfer in reset
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_evt_ready);

  // Event handshake: held until taken, unless reset comes first
  a_evt_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && i_evt_valid && !o_evt_ready |=> i_evt_valid && $stable(
      i_evt
  ));

  // Fixed stamp latency, one stamp per event
  a_stamp_latency :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      accept ##1 i_rst_n [* (STAMP_LATENCY - 1)] |=> o_stamp_valid);
  a_stamp_cause :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n, STAMP_LATENCY
  ) && o_stamp_valid |-> $past(
      accept, STAMP_LATENCY
  ));
  a_stamp_fields :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) o_stamp_valid |-> o_stamp.tag == $past(
      i_evt.tag, STAMP_LATENCY
  ) && o_stamp.seq == $past(
      i_evt.seq, STAMP_LATENCY
  ));

  // A time in 2^-16 ns, wide enough for any seconds value
  function automatic logic signed [127:0] ts_units(input ts_t time_value);
    return ((128'(time_value.sec) * 128'(NS_PER_SEC) + 128'(time_value.ns)) << SUBNS_W) +
        128'(time_value.subns);
  endfunction

  // The subns formed beside the adder is the stamp's
  a_stamp_subns :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) stamp_valid |-> $past(
      add_stamp_subns_r
  ) == stamp_time.subns);

  // The latency with the split subns equals the plain difference
  a_latency_exact :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) lat_done && !lat_err |->
      lat_interval == ival_t'($past(
      ts_units(add_info_2_r.side.decision), 2
  ) - $past(
      ts_units(stamp_time), 2
  )));

  // A good entry gives an in-range sum
  a_good_sum :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      stamp_valid && !o_stamp.flags.sof_bad && !o_stamp.flags.stale |-> !stamp_err);

  // Reservation covers the FIFO and the pipeline
  a_reserve :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) used_r == fifo_level + in_flight);
  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) used_r <= FIFO_FULL);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) lat_done |-> fifo_ready);

  // Message handshake, which reset empties
  a_msg_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_msg_valid && !i_msg_ready |=> o_msg_valid && $stable(
      o_msg
  ));

  // Flag encoding
  a_flags_exclusive :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      o_stamp_valid && o_stamp.flags.stale |-> !o_stamp.flags.sof_bad && !o_stamp.flags.epoch_cross);
  a_lat_flags :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      lat_done && lat_valid |-> push_msg.flags == '0);
`endif

endmodule
