// AXI4-Lite slave front end of the register block.
// We take one write and one read at a time. A write is performed in the cycle after both its address and data are
// held, and BVALID rises in the cycle after that. A read is decoded by the register groups in the cycle after its
// address handshake, selected in the next cycle and returned with RVALID one cycle later. Every ready and valid is a
// register gated only by the reset, so none of them depends on another input in the same cycle.
module lh_csr_axil
  import lh_pkg::*;
  import lh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                    i_csr_awvalid,
    output logic                    o_csr_awready,
    input  logic [  CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [             2:0] i_csr_awprot,
    input  logic                    i_csr_wvalid,
    output logic                    o_csr_wready,
    input  logic [  CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] i_csr_wstrb,
    output logic                    o_csr_bvalid,
    input  logic                    i_csr_bready,
    output logic [             1:0] o_csr_bresp,
    input  logic                    i_csr_arvalid,
    output logic                    o_csr_arready,
    input  logic [  CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [             2:0] i_csr_arprot,
    output logic                    o_csr_rvalid,
    input  logic                    i_csr_rready,
    output logic [  CSR_DATA_W-1:0] o_csr_rdata,
    output logic [             1:0] o_csr_rresp,

    // Register groups
    output csr_wr_t   o_wr,
    output csr_rd_t   o_rd,
    input  csr_word_t i_rd_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Write side state
  logic awready_r;
  logic awready_nxt;
  logic wready_r;
  logic wready_nxt;
  logic aw_held_r;
  logic aw_held_nxt;
  logic w_held_r;
  logic w_held_nxt;
  logic bvalid_r;
  logic bvalid_nxt;
  logic [CSR_ADDR_W-1:0] aw_addr_r;
  csr_word_t w_data_r;
  logic [STRB_W-1:0] w_strb_r;

  // Read side state
  logic arready_r;
  logic arready_nxt;
  logic rd_decode_r;
  logic rd_select_r;
  logic rvalid_r;
  logic rvalid_nxt;
  logic [CSR_ADDR_W-1:0] ar_addr_r;
  csr_word_t rdata_r;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic do_write;
  logic ar_fire;
  logic r_fire;

  assign aw_fire  = i_csr_awvalid && o_csr_awready;
  assign w_fire   = i_csr_wvalid && o_csr_wready;
  assign b_fire   = o_csr_bvalid && i_csr_bready;
  assign do_write = aw_held_r && w_held_r;
  assign ar_fire  = i_csr_arvalid && o_csr_arready;
  assign r_fire   = o_csr_rvalid && i_csr_rready;

  // Write handshakes
  always_comb begin
    aw_held_nxt = (aw_held_r && !do_write) || aw_fire;
    w_held_nxt  = (w_held_r && !do_write) || w_fire;
    bvalid_nxt  = do_write || (bvalid_r && !b_fire);
    awready_nxt = !aw_held_nxt && !bvalid_nxt;
    wready_nxt  = !w_held_nxt && !bvalid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_r <= 1'b0;
      wready_r  <= 1'b0;
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      bvalid_r  <= 1'b0;
    end else begin
      awready_r <= awready_nxt;
      wready_r  <= wready_nxt;
      aw_held_r <= aw_held_nxt;
      w_held_r  <= w_held_nxt;
      bvalid_r  <= bvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_addr_r <= i_csr_awaddr;
    end
    if (w_fire) begin
      w_data_r <= i_csr_wdata;
      w_strb_r <= i_csr_wstrb;
    end
  end

  assign o_wr.en   = do_write;
  assign o_wr.addr = aw_addr_r;
  assign o_wr.data = w_data_r;
  assign o_wr.strb = w_strb_r;

  // Read pipeline: decode, select, return
  always_comb begin
    rvalid_nxt  = rd_select_r || (rvalid_r && !r_fire);
    arready_nxt = !ar_fire && !rd_decode_r && !rd_select_r && !rvalid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arready_r <= 1'b0;
      rd_decode_r <= 1'b0;
      rd_select_r <= 1'b0;
      rvalid_r <= 1'b0;
    end else begin
      arready_r <= arready_nxt;
      rd_decode_r <= ar_fire;
      rd_select_r <= rd_decode_r;
      rvalid_r <= rvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      ar_addr_r <= i_csr_araddr;
    end
    if (rd_select_r) begin
      rdata_r <= i_rd_data;
    end
  end

  assign o_rd.en = rd_decode_r;
  assign o_rd.addr = ar_addr_r;

  // Outputs. The handshake signals are gated with the reset so that nothing is offered or taken in the first
  // cycle of a reset, before the registers have seen a reset edge.
  assign o_csr_awready = awready_r && i_rst_n;
  assign o_csr_wready = wready_r && i_rst_n;
  assign o_csr_bvalid = bvalid_r && i_rst_n;
  assign o_csr_bresp = RESP_OKAY;
  assign o_csr_arready = arready_r && i_rst_n;
  assign o_csr_rvalid = rvalid_r && i_rst_n;
  assign o_csr_rdata = rdata_r;
  assign o_csr_rresp = RESP_OKAY;

  // Protection bits carry no meaning here, so every access is served alike
  // verilator lint_off UNUSEDSIGNAL
  logic unused_prot;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_prot = ^{i_csr_awprot, i_csr_arprot};

`ifndef SYNTHESIS
  // One write in flight: no address or data accepted from the handshake until its response is taken
  a_aw_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (aw_held_r || bvalid_r) |-> !o_csr_awready);
  a_w_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (w_held_r || bvalid_r) |-> !o_csr_wready);
  a_ar_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (rd_decode_r || rd_select_r || rvalid_r) |-> !o_csr_arready);

  // Responses hold until taken
  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (o_csr_bvalid && !i_csr_bready) |=> o_csr_bvalid);
  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (o_csr_rvalid && !i_csr_rready) |=> (o_csr_rvalid && $stable(
      o_csr_rdata
  )));

  // Exactly one response per request, at the fixed distance
  a_write_response :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_rst_n && do_write |=> (o_csr_bvalid && $rose(
      o_csr_bvalid
  )));
  a_read_response :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) ar_fire |=> ##2 $rose(o_csr_rvalid));
  a_no_stray_bvalid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $rose(o_csr_bvalid) |-> $past(do_write));

  // The master must hold valid until ready. One that is reset with the block may drop it in reset.
  a_awvalid_master_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (i_rst_n && i_csr_awvalid && !o_csr_awready) |=> i_csr_awvalid);
  a_wvalid_master_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (i_rst_n && i_csr_wvalid && !o_csr_wready) |=> i_csr_wvalid);
  a_arvalid_master_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (i_rst_n && i_csr_arvalid && !o_csr_arready) |=> i_csr_arvalid);

  // Nothing offered or accepted in any cycle of reset
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_csr_awready && !o_csr_wready && !o_csr_arready
      && !o_csr_bvalid && !o_csr_rvalid));
`endif

endmodule
