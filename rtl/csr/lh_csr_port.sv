// Receive port and stamp lane registers
module lh_csr_port
  import lh_pkg::*;
  import lh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  csr_wr_t   i_wr,
    input  csr_rd_t   i_rd,
    output csr_word_t o_rd_data,

    output tsrx_cfg_t  [     N_PORTS-1:0] o_tsrx_cfg,
    input  tsrx_sts_t  [     N_PORTS-1:0] i_tsrx_sts,
    input  stamp_sts_t [N_FEED_PORTS-1:0] i_stamp_sts
);

  // Register offsets inside one instance
  localparam logic [2:0] RX_LATENCY = 3'd0;
  localparam logic [2:0] RX_CNT_FRAMES = 3'd1;
  localparam logic [2:0] RX_CNT_NO_SIDEBAND = 3'd2;
  localparam logic [2:0] RX_CNT_STRAY_SIDEBAND = 3'd3;
  localparam logic [2:0] RX_CNT_MAC_ERR = 3'd4;
  localparam logic [2:0] RX_LAST_TAG = 3'd5;
  localparam logic [2:0] STAMP_CNT_EVENTS = 3'd0;
  localparam logic [2:0] STAMP_CNT_STALE = 3'd1;
  localparam logic [2:0] STAMP_CNT_SOF_BAD = 3'd2;
  localparam logic [2:0] STAMP_CNT_EPOCH = 3'd3;
  localparam logic [2:0] STAMP_FIFO_LEVEL = 3'd4;

  // Address fields: block in bits 15:8, instance in 7:5, word in 4:2
  localparam int INST_LSB = 5;
  localparam int INST_W = 3;

  logic [N_PORTS-1:0][31:0] rx_latency_r;

  // Receive latency per port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_latency_r <= '0;
    end else begin
      for (int port = 0; port < N_PORTS; port++) begin
        if (write_hit(i_wr, CSR_TSRX_BASE + CSR_ADDR_W'(port) * CSR_TSRX_STRIDE)) begin
          rx_latency_r[port] <= merge_bytes(rx_latency_r[port], i_wr.data, i_wr.strb);
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < N_PORTS; port++) begin
      o_tsrx_cfg[port].rx_latency = rx_latency_r[port];
    end
  end

  // Read decode
  logic rx_block;
  logic stamp_block;
  logic [INST_W-1:0] instance_index;
  logic [2:0] word_index;
  csr_word_t rd_word;
  csr_word_t rd_data_r;

  assign rx_block = i_rd.addr[CSR_ADDR_W-1:8] == CSR_TSRX_BASE[CSR_ADDR_W-1:8];
  assign stamp_block = i_rd.addr[CSR_ADDR_W-1:8] == CSR_STAMP_BASE[CSR_ADDR_W-1:8];
  assign instance_index = i_rd.addr[INST_LSB+:INST_W];
  assign word_index = i_rd.addr[4:2];

  always_comb begin
    rd_word = '0;
    for (int port = 0; port < N_PORTS; port++) begin
      if (rx_block && instance_index == INST_W'(port)) begin
        case (word_index)
          RX_LATENCY:            rd_word = rx_latency_r[port];
          RX_CNT_FRAMES:         rd_word = i_tsrx_sts[port].cnt_frames;
          RX_CNT_NO_SIDEBAND:    rd_word = i_tsrx_sts[port].cnt_no_sideband;
          RX_CNT_STRAY_SIDEBAND: rd_word = i_tsrx_sts[port].cnt_stray_sideband;
          RX_CNT_MAC_ERR:        rd_word = i_tsrx_sts[port].cnt_mac_err;
          RX_LAST_TAG:           rd_word = csr_word_t'(i_tsrx_sts[port].last_tag);
          default:               rd_word = '0;
        endcase
      end
    end
    for (int lane = 0; lane < N_FEED_PORTS; lane++) begin
      if (stamp_block && instance_index == INST_W'(lane)) begin
        case (word_index)
          STAMP_CNT_EVENTS:  rd_word = i_stamp_sts[lane].cnt_events;
          STAMP_CNT_STALE:   rd_word = i_stamp_sts[lane].cnt_stale;
          STAMP_CNT_SOF_BAD: rd_word = i_stamp_sts[lane].cnt_sof_bad;
          STAMP_CNT_EPOCH:   rd_word = i_stamp_sts[lane].cnt_epoch;
          STAMP_FIFO_LEVEL:  rd_word = csr_word_t'(i_stamp_sts[lane].fifo_level);
          default:           rd_word = '0;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd.en) begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;

  // Event pulses go to the interrupt logic, not to registers here
  // verilator lint_off UNUSEDSIGNAL
  logic unused_events;
  // verilator lint_on UNUSEDSIGNAL
  always_comb begin
    unused_events = 1'b0;
    for (int port = 0; port < N_PORTS; port++) begin
      unused_events ^= i_tsrx_sts[port].evt_err;
    end
    for (int lane = 0; lane < N_FEED_PORTS; lane++) begin
      unused_events ^= i_stamp_sts[lane].evt_flag;
    end
  end

`ifndef SYNTHESIS
  // Only software writes change a receive latency, apart from reset in the cycle before
  a_latency_write_only :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $past(
      i_rst_n
  ) && !$stable(
      rx_latency_r
  ) |-> $past(
      i_wr.en
  ));
`endif

endmodule
