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
  localparam int LANE_SUM_W = LANE_W + BYTE_TIME_W + 9;
  localparam int ROUND_SHIFT = 8;
  localparam int IVAL_W = 64;
  localparam int LANE_HALF_W = LANE_W / 2;
  localparam int LANE_PARTS = 1 << LANE_HALF_W;
  localparam int LANES = 1 << LANE_W;
  localparam int LANE_IVAL_W = LANE_SUM_W - ROUND_SHIFT;
  localparam logic signed [LANE_SUM_W-1:0] ROUND_HALF = LANE_SUM_W'(128);
  // Table loads held off after reset, until the stages in front of it hold values taken after the reset
  localparam int FILL_CYCLES = 3;
  localparam int FILL_W = $clog2(FILL_CYCLES + 1);

  // Local copy of the time bus and configuration. The second edge and step marks are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  tod_bus_t                   tod_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       tod_live_r;
  logic     [     FILL_W-1:0] fill_r;
  logic     [BYTE_TIME_W-1:0] byte_time_in_r;
  logic     [           31:0] rx_latency_in_r;
  logic     [BYTE_TIME_W-1:0] byte_time_r;
  logic     [BYTE_TIME_W+1:0] byte_time_3_r;
  logic     [ LANE_SUM_W-1:0] lane_bias_r;

  // Lane offsets: multiples of the byte time for the low and high lane bits, then the table
  logic     [ LANE_SUM_W-1:0] low_term_r           [LANE_PARTS];
  logic     [ LANE_SUM_W-1:0] high_term_r          [LANE_PARTS];
  logic     [LANE_IVAL_W-1:0] lane_table_r         [     LANES];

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
  logic                       cap_valid_r;
  ts_t                        cap_time_r;
  logic     [            3:0] cap_epoch_r;
  ival_t                      cap_interval_r;
  logic                       cap_ok_r;
  logic     [      TAG_W-1:0] cap_tag_r;
  logic     [      TAG_W-1:0] next_tag_r;

  // Side data beside the adder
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
    byte_time_r <= byte_time_in_r;
    byte_time_3_r <= (BYTE_TIME_W + 2)'(byte_time_in_r) + (BYTE_TIME_W + 2)'({byte_time_in_r, 1'b0});
    lane_bias_r <= ROUND_HALF - LANE_SUM_W'({rx_latency_in_r, 8'd0});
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
  // follows the configuration four cycles behind. Each lane product is split as lane[1:0] x byte
  // time plus lane[3:2] x 4 x byte time, and the rounding bias and the latency ride on the low part.
  always_ff @(posedge i_clk) begin
    low_term_r[0]  <= lane_bias_r;
    low_term_r[1]  <= LANE_SUM_W'(byte_time_r) + lane_bias_r;
    low_term_r[2]  <= LANE_SUM_W'({byte_time_r, 1'b0}) + lane_bias_r;
    low_term_r[3]  <= LANE_SUM_W'(byte_time_3_r) + lane_bias_r;
    high_term_r[0] <= '0;
    high_term_r[1] <= LANE_SUM_W'({byte_time_r, 2'b0});
    high_term_r[2] <= LANE_SUM_W'({byte_time_r, 3'b0});
    high_term_r[3] <= LANE_SUM_W'({byte_time_3_r, 2'b0});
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
    // The low bits of the sums are rounded away
    /* verilator lint_off UNUSEDSIGNAL */
    localparam logic [LANE_SUM_W-1:0] RESET_SUM = LANE_SUM_W'(lane) * LANE_SUM_W'(BYTE_TIME_DEFAULT) +
        ROUND_HALF;
    logic [LANE_SUM_W-1:0] lane_sum;
    /* verilator lint_on UNUSEDSIGNAL */

    assign lane_sum = low_term_r[lane%LANE_PARTS] + high_term_r[lane/LANE_PARTS];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_table_r[lane] <= RESET_SUM[LANE_SUM_W-1:ROUND_SHIFT];
      end else if (fill_r == '0) begin
        lane_table_r[lane] <= lane_sum[LANE_SUM_W-1:ROUND_SHIFT];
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

  // Capture in every cycle. Only cap_valid_r says that a frame started, which keeps the stream
  // inputs off the enables of these flops.
  always_ff @(posedge i_clk) begin
    cap_time_r <= tod_live_r ? tod_r.now : '0;
    cap_epoch_r <= tod_live_r ? tod_r.epoch : '0;
    cap_interval_r <= lane_interval;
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

  // SOF time
  lh_ts_add u_sof_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cap_valid_r),
      .i_ts   (cap_time_r),
      .i_ival (cap_interval_r),
      .o_valid(sof_valid),
      .o_ts   (sof_time),
      .o_err  (sof_err)
  );

  always_ff @(posedge i_clk) begin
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

    assign o_tag_valid = cap_valid_r;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_beat && i_rst_n ##1 i_rst_n [* 2] |=> sof_valid);
  a_write_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n, 3
  ) && sof_valid |-> $past(
      first_beat, 3
  ));

  // Tags count up from zero, one per frame
  a_tag_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_valid_r |-> cap_tag_r == $past(
      next_tag_r
  ));
  a_tag_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_valid_r |-> next_tag_r == cap_tag_r + 1'b1);

  // The lane offset is under one second, so the adder only errs on a negative result
  a_lane_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_valid_r |-> (cap_interval_r < $signed(
      IVAL_PER_SEC
  )) && (cap_interval_r > -$signed(
      IVAL_PER_SEC
  )));

  // Sideband and first beat are exclusive outcomes of one cycle
  a_sideband_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(no_sideband && stray_sideband));
`endif

endmodule
