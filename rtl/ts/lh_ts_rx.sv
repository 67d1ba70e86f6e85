// Ingress timestamp unit of one receive port.
// We take the bus time in the cycle of a frame's first beat, add the SFD lane times the byte time and
// subtract the port's receive latency. Every frame gets the next 16-bit tag. Feed instances present the
// tag one cycle after the first beat and write the SOF time into a 64-entry table, indexed by the low
// tag bits, three cycles after the first beat, where the message stamper reads it back.
module lh_ts_rx
  import lh_pkg::*;
#(
    parameter int FEED = 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  tod_bus_t                   i_tod,
    input  logic       [         31:0] i_byte_time,
    input  tsrx_cfg_t                  i_cfg,
    input  logic                       i_rx_tvalid,
    // Frame contents are never looked at, only the beat framing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [ STREAM_W-1:0] i_rx_tdata,
    input  logic       [   KEEP_W-1:0] i_rx_tkeep,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_rx_tlast,
    input  logic                       i_rx_tuser,
    input  logic                       i_sof_valid,
    input  logic       [   LANE_W-1:0] i_sof_lane,
    output logic                       o_tag_valid,
    output logic       [    TAG_W-1:0] o_tag,
    input  logic                       i_sof_rd_en,
    input  logic       [SOF_IDX_W-1:0] i_sof_rd_idx,
    output sof_entry_t                 o_sof_rd_data,
    output logic                       o_sof_rd_valid,
    output logic                       o_sof_info_valid,
    output sof_info_t                  o_sof_info,
    output tsrx_sts_t                  o_sts
);

  localparam int BYTE_TIME_W = 32;
  localparam int LATENCY_W = 32;
  localparam int PRODUCT_W = LANE_W + BYTE_TIME_W;
  localparam int ROUND_SHIFT = 8;
  localparam int IVAL_W = 64;
  localparam int LANES = 1 << LANE_W;
  localparam int MULTIPLES = 6;
  localparam int MULTIPLE_OF[MULTIPLES] = '{1, 3, 5, 7, 9, 15};
  localparam logic [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(128);
  localparam int ROUND_W = PRODUCT_W - ROUND_SHIFT;
  localparam int LANE_IVAL_W = LATENCY_W + 5;
  localparam int SEC_W = 48;
  localparam int NS_W = 32;
  // Table loads held off after reset, until the stages in front of it hold values taken after the reset
  localparam int FILL_CYCLES = 3;
  localparam int FILL_W = $clog2(FILL_CYCLES + 1);

  function automatic int multiple_index(input int odd);
    for (int index = 0; index < MULTIPLES; index++) begin
      if (MULTIPLE_OF[index] == odd) begin
        return index;
      end
    end
    return 0;
  endfunction

  localparam int ONE = multiple_index(1);
  localparam int THREE = multiple_index(3);
  localparam int FIVE = multiple_index(5);

  // Local copy of the time bus and configuration. The second edge and step marks are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  tod_bus_t                   tod_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       tod_live_r;
  logic     [     FILL_W-1:0] fill_r;
  logic     [BYTE_TIME_W-1:0] byte_time_in_r;
  logic     [  LATENCY_W-1:0] rx_latency_in_r;
  logic     [    LATENCY_W:0] latency_neg_r;
  logic     [    LATENCY_W:0] latency_neg_2_r;

  // Lane offsets: odd multiples of the byte time, every lane's rounded product, then the table
  logic     [  PRODUCT_W-1:0] odd_multiple_r       [MULTIPLES];
  logic     [    ROUND_W-1:0] lane_round_r         [    LANES];
  logic     [LANE_IVAL_W-1:0] lane_table_r         [    LANES];

  // Frame framing
  logic                       in_frame_r;
  logic                       first_beat;
  logic                       no_sideband;
  logic                       stray_sideband;
  logic                       mac_error;

  // SFD lane offset
  logic     [     LANE_W-1:0] lane_used;
  ival_t                      lane_interval;

  // Capture stage, one cycle after the first beat
  logic     [    SUBNS_W-1:0] bus_subns;
  logic     [      LANES-1:0] lane_carry;
  logic                       cap_valid_r;
  logic     [      SEC_W-1:0] cap_sec_r;
  logic     [       NS_W-1:0] cap_ns_r;
  logic     [    SUBNS_W-1:0] cap_subns_r;
  logic                       cap_carry_r;
  logic     [            3:0] cap_epoch_r;
  ival_t                      cap_interval_r;
  logic                       cap_ok_r;
  logic     [      TAG_W-1:0] cap_tag_r;
  logic     [      TAG_W-1:0] next_tag_r;

  // Adder inputs and the side data beside it
  ts_t                        add_time;
  ival_t                      add_interval;
  // The adder's subns result is replaced
  /* verilator lint_off UNUSEDSIGNAL */
  ts_t                        add_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    SUBNS_W-1:0] add_subns_1_r;
  logic     [    SUBNS_W-1:0] add_subns_2_r;
  logic     [            3:0] add_epoch_1_r;
  logic                       add_ok_1_r;
  logic     [      TAG_W-1:0] add_tag_1_r;
  logic     [            3:0] add_epoch_2_r;
  logic                       add_ok_2_r;
  logic     [      TAG_W-1:0] add_tag_2_r;

  // Adder result, three cycles after the first beat
  logic                       sof_valid;
  ts_t                        sof_time;
  logic                       sof_err;
  logic                       sof_ok;

  // Counters
  logic     [      CNT_W-1:0] cnt_frames_r;
  logic     [      CNT_W-1:0] cnt_no_sideband_r;
  logic     [      CNT_W-1:0] cnt_stray_sideband_r;
  logic     [      CNT_W-1:0] cnt_mac_err_r;
  logic                       no_sideband_r;
  logic                       stray_sideband_r;
  logic                       mac_error_r;
  logic                       evt_err;

  // Bus and configuration registers
  always_ff @(posedge i_clk) begin
    tod_r <= i_tod;
    byte_time_in_r <= i_byte_time;
    rx_latency_in_r <= i_cfg.rx_latency;
    latency_neg_r <= -(LATENCY_W + 1)'(rx_latency_in_r);
    latency_neg_2_r <= latency_neg_r;
  end

  // The bus copy still holds the time from before a reset in the cycle after it, so that cycle
  // captures time 0 in epoch 0 instead, as the reset bus would give.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_live_r <= 1'b0;
    end else begin
      tod_live_r <= 1'b1;
    end
  end

  // The sideband arrives late in the cycle, so the lane offset minus the receive latency is held
  // in a 16-entry table, one entry per lane, and the first beat only selects its entry. The table
  // follows the configuration four cycles behind, with one add in each stage. The first forms six
  // odd multiples of the byte time, each of two shifted terms. The second rounds every lane's
  // product, which is one of them shifted, or for lanes 11 and 13 the sum of two. The third takes
  // the latency off. We form the products once for all lanes, rather than as two parts per lane,
  // because synthesis shares the byte time registers with the other units and a part per lane would
  // load each bit with 16 adders.
  for (genvar index = 0; index < MULTIPLES; index++) begin : g_odd_multiple
    always_ff @(posedge i_clk) begin
      odd_multiple_r[index] <= PRODUCT_W'(MULTIPLE_OF[index]) * PRODUCT_W'(byte_time_in_r);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_round
    if (lane == 0) begin : g_zero
      assign lane_round_r[lane] = '0;
    end else begin : g_product
      localparam int SHIFT = $clog2(lane & -lane);
      localparam int ODD = lane >> SHIFT;
      // The bits below the rounding bit are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      logic [PRODUCT_W-1:0] product;
      logic [PRODUCT_W-1:0] rounded;
      /* verilator lint_on UNUSEDSIGNAL */

      if (ODD == 11) begin : g_eleven
        assign product = odd_multiple_r[THREE] + (odd_multiple_r[ONE] << 3);
      end else if (ODD == 13) begin : g_thirteen
        assign product = odd_multiple_r[FIVE] + (odd_multiple_r[ONE] << 3);
      end else begin : g_shifted
        assign product = odd_multiple_r[multiple_index(ODD)] << SHIFT;
      end

      assign rounded = product + ROUND_HALF;

      always_ff @(posedge i_clk) begin
        lane_round_r[lane] <= rounded[PRODUCT_W-1:ROUND_SHIFT];
      end
    end
  end

  // Reset loads the table for the register block's reset values, and the stages in front of it,
  // which are not reset, refill from the inputs while the loads are held off. So a reset of any
  // length leaves no older setting in the table.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= FILL_W'(FILL_CYCLES);
    end else if (fill_r != '0) begin
      fill_r <= fill_r - 1'b1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_table
    localparam logic [PRODUCT_W-1:0] RESET_PRODUCT = PRODUCT_W'(lane) * PRODUCT_W'(BYTE_TIME_DEFAULT);
    localparam logic [LANE_IVAL_W-1:0] RESET_ENTRY = LANE_IVAL_W'(RESET_PRODUCT[PRODUCT_W-1:ROUND_SHIFT]) +
        LANE_IVAL_W'(RESET_PRODUCT[ROUND_SHIFT-1]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_table_r[lane] <= RESET_ENTRY;
      end else if (fill_r == '0) begin
        lane_table_r[lane] <= LANE_IVAL_W'(lane_round_r[lane]) +
            {{(LANE_IVAL_W - LATENCY_W - 1) {latency_neg_2_r[LATENCY_W]}}, latency_neg_2_r};
      end
    end
  end

  // Beat classification
  assign first_beat = i_rx_tvalid && !in_frame_r;
  assign no_sideband = first_beat && !i_sof_valid;
  assign stray_sideband = i_sof_valid && !first_beat;
  assign mac_error = i_rx_tvalid && i_rx_tlast && i_rx_tuser;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (i_rx_tvalid) begin
      in_frame_r <= !i_rx_tlast;
    end
  end

  // Lane offset minus receive latency
  assign lane_used = i_sof_valid ? i_sof_lane : '0;
  assign lane_interval = {
    {(IVAL_W - LANE_IVAL_W) {lane_table_r[lane_used][LANE_IVAL_W-1]}}, lane_table_r[lane_used]
  };

  // The bus time loads at a first beat only. Loaded in every cycle, the copies in the five units
  // are equal, and synthesis merges them into one register that drives all five adders.
  always_ff @(posedge i_clk) begin
    if (first_beat) begin
      cap_sec_r   <= tod_live_r ? tod_r.now.sec : '0;
      cap_ns_r    <= tod_live_r ? tod_r.now.ns : '0;
      cap_subns_r <= bus_subns;
      cap_epoch_r <= tod_live_r ? tod_r.epoch : '0;
    end
  end

  // The carry out of the subns sum is found here for every lane entry, and the lane selects one,
  // so the adder's first stage starts its ns add with the carry in a register. The subns sum itself
  // is formed beside that stage. The lane entry loads in every cycle, which keeps the late sideband
  // off a load enable. Only cap_valid_r says that a frame started.
  assign bus_subns = tod_live_r ? tod_r.now.subns : '0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_carry
    logic [SUBNS_W:0] lane_subns_sum;

    assign lane_subns_sum   = {1'b0, bus_subns} + {1'b0, lane_table_r[lane][SUBNS_W-1:0]};
    assign lane_carry[lane] = lane_subns_sum[SUBNS_W];
  end

  always_ff @(posedge i_clk) begin
    cap_interval_r <= lane_interval;
    cap_carry_r <= lane_carry[lane_used];
    cap_ok_r <= i_sof_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
      cap_tag_r   <= '0;
      next_tag_r  <= '0;
    end else begin
      cap_valid_r <= first_beat;
      if (first_beat) begin
        cap_tag_r  <= next_tag_r;
        next_tag_r <= next_tag_r + 1'b1;
      end
    end
  end

  // SOF time. The adder's subns inputs are both the registered carry in bit 15, so their sum
  // carries exactly when the true subns sum does, and its subns result, always 0, is replaced by
  // the true sum formed beside it. Seconds, ns and the interval above the subns go in unchanged.
  assign add_time = {cap_sec_r, cap_ns_r, cap_carry_r, (SUBNS_W - 1)'(0)};
  assign add_interval = {cap_interval_r[IVAL_W-1:SUBNS_W], cap_carry_r, (SUBNS_W - 1)'(0)};

  lh_ts_add u_sof_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cap_valid_r),
      .i_ts   (add_time),
      .i_ival (add_interval),
      .o_valid(sof_valid),
      .o_ts   (add_sum),
      .o_err  (sof_err)
  );

  assign sof_time = {add_sum.sec, add_sum.ns, add_subns_2_r};

  always_ff @(posedge i_clk) begin
    add_subns_1_r <= cap_subns_r + cap_interval_r[SUBNS_W-1:0];
    add_subns_2_r <= add_subns_1_r;
    add_epoch_1_r <= cap_epoch_r;
    add_ok_1_r <= cap_ok_r;
    add_tag_1_r <= cap_tag_r;
    add_epoch_2_r <= add_epoch_1_r;
    add_ok_2_r <= add_ok_1_r;
    add_tag_2_r <= add_tag_1_r;
  end

  // A negative result can only follow a set to a time near zero. We mark it not ok.
  assign sof_ok = add_ok_2_r && !sof_err;

  assign o_sof_info_valid = sof_valid;
  assign o_sof_info.sof = sof_time;
  assign o_sof_info.epoch = add_epoch_2_r;
  assign o_sof_info.ok = sof_ok;
  assign o_sof_info.tag = add_tag_2_r;

  // Frame tag and SOF table
  if (FEED != 0) begin : g_feed
    logic       [SOF_DEPTH-1:0] entry_valid_r;
    logic                       rd_valid_r;
    sof_entry_t                 sof_entry;

    assign o_tag_valid = cap_valid_r && i_rst_n;
    assign o_tag = cap_tag_r;

    assign sof_entry.sof = sof_time;
    assign sof_entry.epoch = add_epoch_2_r;
    assign sof_entry.tag_hi = add_tag_2_r[TAG_W-1:SOF_IDX_W];
    assign sof_entry.ok = sof_ok;

    lh_ram_1r1w #(
        .WIDTH($bits(sof_entry_t)),
        .DEPTH(SOF_DEPTH)
    ) u_sof_table (
        .i_clk    (i_clk),
        .i_wr_en  (sof_valid),
        .i_wr_addr(add_tag_2_r[SOF_IDX_W-1:0]),
        .i_wr_data(sof_entry),
        .i_rd_en  (i_sof_rd_en),
        .i_rd_addr(i_sof_rd_idx),
        .o_rd_data(o_sof_rd_data)
    );

    // The table RAM is not cleared by reset, so these flops say which entries were written since
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        entry_valid_r <= '0;
        rd_valid_r <= 1'b0;
      end else begin
        if (sof_valid) begin
          entry_valid_r[add_tag_2_r[SOF_IDX_W-1:0]] <= 1'b1;
        end
        if (i_sof_rd_en) begin
          rd_valid_r <= entry_valid_r[i_sof_rd_idx];
        end
      end
    end

    assign o_sof_rd_valid = rd_valid_r;

  end else begin : g_timing
    // Timing frames go to the PTP parser with their SOF info and need no table
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_rd;
    assign unused_rd = i_sof_rd_en ^ (^i_sof_rd_idx);
    /* verilator lint_on UNUSEDSIGNAL */

    assign o_tag_valid = 1'b0;
    assign o_tag = '0;
    assign o_sof_rd_data = '0;
    assign o_sof_rd_valid = 1'b0;
  end

  // Counters and error pulse. The beat outcomes are registered first, so the stream inputs do
  // not reach the counters' carry chains.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_sideband_r <= 1'b0;
      stray_sideband_r <= 1'b0;
      mac_error_r <= 1'b0;
      cnt_frames_r <= '0;
      cnt_no_sideband_r <= '0;
      cnt_stray_sideband_r <= '0;
      cnt_mac_err_r <= '0;
    end else begin
      no_sideband_r <= no_sideband;
      stray_sideband_r <= stray_sideband;
      mac_error_r <= mac_error;
      if (cap_valid_r) begin
        cnt_frames_r <= cnt_frames_r + 1'b1;
      end
      if (no_sideband_r) begin
        cnt_no_sideband_r <= cnt_no_sideband_r + 1'b1;
      end
      if (stray_sideband_r) begin
        cnt_stray_sideband_r <= cnt_stray_sideband_r + 1'b1;
      end
      if (mac_error_r) begin
        cnt_mac_err_r <= cnt_mac_err_r + 1'b1;
      end
    end
  end

  assign evt_err = no_sideband_r || stray_sideband_r || mac_error_r;

  assign o_sts.last_tag = cap_tag_r;
  assign o_sts.cnt_frames = cnt_frames_r;
  assign o_sts.cnt_no_sideband = cnt_no_sideband_r;
  assign o_sts.cnt_stray_sideband = cnt_stray_sideband_r;
  assign o_sts.cnt_mac_err = cnt_mac_err_r;
  assign o_sts.evt_err = evt_err;

`ifndef SYNTHESIS
  // The table write lands three cycles after the first beat
  if (TS_ADD_LAT != 2) begin : g_bad_latency
    $error("lh_ts_rx expects a two-cycle timestamp adder");
  end

  // A reset inside the three cycles cancels the write, so the property asks for reset to stay high
  a_write_delay :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      first_beat && i_rst_n ##1 i_rst_n [* 2] |=> sof_valid);
  a_write_cause :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n, 3
  ) && sof_valid |-> $past(
      first_beat, 3
  ));

  // The adder's own subns sum is 0, so its carry was the registered one
  a_subns_carry :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) sof_valid |-> add_sum.subns == '0);

  // Tags count up from zero, one per frame
  a_tag_step :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) cap_valid_r |-> cap_tag_r == $past(
      next_tag_r
  ));
  a_tag_next :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      cap_valid_r |-> next_tag_r == cap_tag_r + 1'b1);

  // The lane offset is under one second, so the adder only errs on a negative result
  a_lane_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      cap_valid_r |-> (cap_interval_r < $signed(
      IVAL_PER_SEC
  )) && (cap_interval_r > -$signed(
      IVAL_PER_SEC
  )));

  // Sideband and first beat are exclusive outcomes of one cycle
  a_sideband_outcome :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(no_sideband && stray_sideband));
`endif

endmodule
