// Pulse per second and event capture
//
// The pulse is started from a prediction rather than from the seconds changing. The bus's position in its
// second is compared with one second less lead + 4 addends, and the first bus cycle inside that window claims
// the next second. A step or set that lands past a boundary claims the second it lands in. The last claimed
// second is kept, so no second is claimed twice in a row, and a started pulse always runs its full width.
// Event pin edges are stamped with the bus copy less two addends and queued for the registers.
module lh_pps
  import lh_pkg::*;
  import lh_pps_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  tod_bus_t        i_tod,
    input  logic     [39:0] i_addend,
    input  pps_cfg_t        i_cfg,
    input  logic            i_locked,
    input  logic            i_ext_event,
    output logic            o_pps,
    output pps_sts_t        o_sts
);

  localparam int SEC_W = 48;
  localparam int ADDEND_W = 40;
  // Position in the second, {ns, subns}, in 2^-16 ns
  localparam int TAIL_W = 32 + SUBNS_W;
  localparam logic [TAIL_W-1:0] SEC_UNITS = TAIL_W'(NS_PER_SEC) << SUBNS_W;
  // Bus copy, compare, claim and pulse register
  localparam int LOOK_DEPTH = 4;
  localparam int N_W = PPS_LEAD_W + 1;
  // The addend is multiplied in four slices, summed in pairs and then whole
  localparam int SLICES = 4;
  localparam int SLICE_W = ADDEND_W / SLICES;
  localparam int PART_W = N_W + SLICE_W;
  localparam int PAIR_W = PART_W + SLICE_W + 1;
  // N addends in 2^-16 ns: below 2^(N_W + ADDEND_W - SUBNS_W)
  localparam int THR_W = N_W + ADDEND_W - SUBNS_W;
  // Cycles between the pin and the bus copy the capture reads
  localparam int SYNC_STAGES = 2;
  localparam int DELAY_W = ADDEND_W + $clog2(SYNC_STAGES) - SUBNS_W;
  localparam int ENTRY_W = 4 + $bits(ts_t);

  // Window pipeline starts as if the lead had been 0 at the nominal addend
  localparam logic [N_W-1:0] N_RESET = N_W'(LOOK_DEPTH);
  localparam logic [63:0] LOOK_NOMINAL = 64'(LOOK_DEPTH) * 64'(ADDEND_NOMINAL);
  localparam logic [THR_W-1:0] THR_RESET = THR_W'(LOOK_NOMINAL >> SUBNS_W);
  localparam logic [TAIL_W-1:0] WINDOW_RESET = SEC_UNITS - TAIL_W'(THR_RESET);

  // Input copies
  tod_bus_t                   tod_r;
  logic     [   ADDEND_W-1:0] addend_r;
  logic                       locked_r;
  logic                       enable_r;
  logic                       lock_gate_r;
  logic     [PPS_WIDTH_W-1:0] width_less_r;
  logic                       evt_enable_r;

  // Window
  logic     [        N_W-1:0] look_r;
  logic     [     PART_W-1:0] part_r          [SLICES];
  logic     [     PAIR_W-1:0] pair_lo_r;
  logic     [     PAIR_W-1:0] pair_hi_r;
  logic     [      THR_W-1:0] thr_r;
  logic     [     TAIL_W-1:0] window_r;
  logic     [     TAIL_W-1:0] tail;

  // Claim
  logic     [      SEC_W-1:0] prev_sec_r;
  logic                       hit_r;
  logic                       forward_r;
  logic     [      SEC_W-1:0] sec_r;
  logic     [      SEC_W-1:0] next_sec_r;
  logic                       claim_next;
  logic                       claim_now;
  logic                       claim;
  logic                       allowed;
  logic                       start_req_r;
  logic                       start;
  logic     [      SEC_W-1:0] last_sec_r;

  // Pulse
  logic                       pps_r;
  logic     [PPS_WIDTH_W-1:0] remain_r;
  logic     [      CNT_W-1:0] cnt_pulses_r;

  // Event capture
  logic                       pin_sync;
  logic                       pin_prev_r;
  logic                       edge_r;
  logic     [    DELAY_W-1:0] delay;
  logic     [       TAIL_W:0] cap_diff;
  logic                       diff_valid_r;
  logic     [     TAIL_W-1:0] diff_r;
  logic                       diff_borrow_r;
  logic     [      SEC_W-1:0] diff_sec_r;
  logic     [      SEC_W-1:0] diff_sec_less_r;
  logic                       diff_sec_zero_r;
  logic     [            3:0] diff_epoch_r;
  logic                       cap_valid_r;
  ts_t                        cap_time_r;
  logic     [            3:0] cap_epoch_r;
  logic     [     TAIL_W-1:0] wrapped_tail;

  // Queue
  logic                       fifo_ready;
  logic                       fifo_valid;
  logic     [    ENTRY_W-1:0] fifo_head;
  logic     [PPS_LEVEL_W-1:0] fifo_level;
  ts_t                        head_time;
  logic     [            3:0] head_epoch;
  logic     [      CNT_W-1:0] cnt_events_r;
  logic     [      CNT_W-1:0] cnt_overflow_r;
  logic                       evt_event_r;
  logic                       evt_overflow_r;

  // Input copies, all reset so nothing of the time before a reset is used after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_r        <= '0;
      addend_r     <= ADDEND_NOMINAL;
      locked_r     <= 1'b0;
      enable_r     <= 1'b0;
      lock_gate_r  <= 1'b0;
      width_less_r <= '0;
      evt_enable_r <= 1'b0;
    end else begin
      tod_r        <= i_tod;
      addend_r     <= i_addend;
      locked_r     <= i_locked;
      enable_r     <= i_cfg.enable;
      lock_gate_r  <= i_cfg.lock_gate;
      width_less_r <= (i_cfg.width == '0) ? '0 : i_cfg.width - 1'b1;
      evt_enable_r <= i_cfg.evt_enable;
    end
  end

  // Window start: one second less (lead + 4) addends. The product is taken by slices of the addend. The
  // upper pair is a whole number of 2^-16 ns, so dropping the low bits of the lower pair alone is exact.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_r    <= N_RESET;
      pair_lo_r <= PAIR_W'(LOOK_NOMINAL[2*SLICE_W-1:0]);
      pair_hi_r <= PAIR_W'(LOOK_NOMINAL >> (2 * SLICE_W));
      thr_r     <= THR_RESET;
      window_r  <= WINDOW_RESET;
    end else begin
      look_r    <= N_W'(i_cfg.lead) + N_W'(LOOK_DEPTH);
      pair_lo_r <= PAIR_W'(part_r[0]) + (PAIR_W'(part_r[1]) << SLICE_W);
      pair_hi_r <= PAIR_W'(part_r[2]) + (PAIR_W'(part_r[3]) << SLICE_W);
      thr_r     <= (THR_W'(pair_hi_r) << (2 * SLICE_W - SUBNS_W)) + THR_W'(pair_lo_r >> SUBNS_W);
      window_r  <= SEC_UNITS - TAIL_W'(thr_r);
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        part_r[slice] <= PART_W'(LOOK_DEPTH) * PART_W'(ADDEND_NOMINAL[slice*SLICE_W+:SLICE_W]);
      end else begin
        part_r[slice] <= PART_W'(look_r) * PART_W'(addend_r[slice*SLICE_W+:SLICE_W]);
      end
    end
  end

  // Compare stage
  assign tail = {tod_r.now.ns, tod_r.now.subns};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_sec_r <= '0;
      hit_r      <= 1'b0;
      forward_r  <= 1'b0;
      sec_r      <= '0;
      next_sec_r <= SEC_W'(1);
    end else begin
      prev_sec_r <= tod_r.now.sec;
      hit_r      <= tail >= window_r;
      forward_r  <= tod_r.stepped && (tod_r.now.sec > prev_sec_r);
      sec_r      <= tod_r.now.sec;
      next_sec_r <= tod_r.now.sec + 1'b1;
    end
  end

  // Claim stage: the next second from inside the window, else the second a forward step landed in
  assign claim_next = hit_r && (next_sec_r != last_sec_r);
  assign claim_now = forward_r && (sec_r != last_sec_r);
  assign claim = claim_next || claim_now;
  assign allowed = enable_r && (!lock_gate_r || locked_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_sec_r  <= '0;
      start_req_r <= 1'b0;
    end else begin
      if (claim_next) begin
        last_sec_r <= next_sec_r;
      end else if (claim_now) begin
        last_sec_r <= sec_r;
      end
      start_req_r <= claim && allowed;
    end
  end

  // Pulse stage. A claim that finds the pulse still high is dropped, so pulses never merge.
  assign start = start_req_r && !pps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_r        <= 1'b0;
      remain_r     <= '0;
      cnt_pulses_r <= '0;
    end else begin
      if (start) begin
        pps_r        <= 1'b1;
        remain_r     <= width_less_r;
        cnt_pulses_r <= cnt_pulses_r + 1'b1;
      end else if (pps_r) begin
        if (remain_r == '0) begin
          pps_r <= 1'b0;
        end else begin
          remain_r <= remain_r - 1'b1;
        end
      end
    end
  end

  // Event pin
  lh_sync2 #(
      .WIDTH(1)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_ext_event),
      .o_sync (pin_sync)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_prev_r <= 1'b0;
      edge_r     <= 1'b0;
    end else begin
      pin_prev_r <= pin_sync;
      edge_r     <= pin_sync && !pin_prev_r && evt_enable_r;
    end
  end

  // Capture, first stage: position in the second less the delay, with the seconds and one less in parallel
  assign delay = DELAY_W'(addend_r >> (SUBNS_W - $clog2(SYNC_STAGES)));
  assign cap_diff = {1'b0, tail} - (TAIL_W + 1)'(delay);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_valid_r <= 1'b0;
    end else begin
      diff_valid_r <= edge_r;
    end
  end

  always_ff @(posedge i_clk) begin
    diff_r          <= cap_diff[TAIL_W-1:0];
    diff_borrow_r   <= cap_diff[TAIL_W];
    diff_sec_r      <= tod_r.now.sec;
    diff_sec_less_r <= tod_r.now.sec - 1'b1;
    diff_sec_zero_r <= tod_r.now.sec == '0;
    diff_epoch_r    <= tod_r.epoch;
  end

  // Capture, second stage: a borrow takes one second back, and below time zero the stamp is zero
  assign wrapped_tail = diff_r + SEC_UNITS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
      cap_time_r  <= '0;
      cap_epoch_r <= '0;
    end else begin
      cap_valid_r <= diff_valid_r;
      cap_epoch_r <= diff_epoch_r;
      if (!diff_borrow_r) begin
        cap_time_r <= {diff_sec_r, diff_r};
      end else if (diff_sec_zero_r) begin
        cap_time_r <= '0;
      end else begin
        cap_time_r <= {diff_sec_less_r, wrapped_tail};
      end
    end
  end

  // Queue
  lh_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(PPS_FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cap_valid_r),
      .o_ready(fifo_ready),
      .i_data ({cap_epoch_r, cap_time_r}),
      .o_valid(fifo_valid),
      .i_ready(i_cfg.evt_pop),
      .o_data (fifo_head),
      .o_count(fifo_level)
  );

  assign {head_epoch, head_time} = fifo_valid ? fifo_head : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_events_r   <= '0;
      cnt_overflow_r <= '0;
      evt_event_r    <= 1'b0;
      evt_overflow_r <= 1'b0;
    end else begin
      if (cap_valid_r && fifo_ready) begin
        cnt_events_r <= cnt_events_r + 1'b1;
      end
      if (cap_valid_r && !fifo_ready) begin
        cnt_overflow_r <= cnt_overflow_r + 1'b1;
      end
      evt_event_r    <= cap_valid_r && fifo_ready;
      evt_overflow_r <= cap_valid_r && !fifo_ready;
    end
  end

  assign o_pps = pps_r;

  always_comb begin
    o_sts              = '0;
    o_sts.pulse        = pps_r;
    o_sts.locked       = locked_r;
    o_sts.last_sec     = last_sec_r;
    o_sts.evt_valid    = fifo_valid;
    o_sts.evt_level    = fifo_level;
    o_sts.evt_time     = head_time;
    o_sts.evt_epoch    = head_epoch;
    o_sts.cnt_pulses   = cnt_pulses_r;
    o_sts.cnt_events   = cnt_events_r;
    o_sts.cnt_overflow = cnt_overflow_r;
    o_sts.evt_event    = evt_event_r;
    o_sts.evt_overflow = evt_overflow_r;
  end

  // The rollover flag is not needed: the window and the step rule find every boundary
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bus;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_bus = tod_r.sec_edge;

`ifndef SYNTHESIS
  // A started pulse runs down its width and then drops
  a_pulse_runs :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && pps_r && remain_r != '0 && !start |=> pps_r && remain_r == $past(
      remain_r
  ) - 1'b1);
  a_pulse_ends :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) pps_r && remain_r == '0 |=> !pps_r);

  // The pulse rises only from a claim
  a_rise_from_claim :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !pps_r ##1 pps_r |-> $past(claim, 2));

  // The stamp plus the delay is the bus copy it was taken from, unless it was held at zero
  ts_t chk_copy_1_r;
  ts_t chk_copy_2_r;
  logic [DELAY_W-1:0] chk_delay_1_r;
  logic [DELAY_W-1:0] chk_delay_2_r;

  always_ff @(posedge i_clk) begin
    chk_copy_1_r  <= tod_r.now;
    chk_copy_2_r  <= chk_copy_1_r;
    chk_delay_1_r <= delay;
    chk_delay_2_r <= chk_delay_1_r;
  end

  function automatic logic [95:0] ts_units(input ts_t value);
    return 96'(value.sec) * 96'(SEC_UNITS) + 96'({value.ns, value.subns});
  endfunction

  a_stamp_exact :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) cap_valid_r && ($past(
      i_rst_n, 3
  )) |-> (cap_time_r == '0 && ts_units(
      chk_copy_2_r
  ) < 96'(chk_delay_2_r)) || (ts_units(
      cap_time_r
  ) + 96'(chk_delay_2_r) == ts_units(
      chk_copy_2_r
  )));

  // The first capture stage has no reset, so a stamp is checked only with its valid
  a_stamp_ns_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) cap_valid_r |-> cap_time_r.ns < NS_PER_SEC);
`endif

endmodule
