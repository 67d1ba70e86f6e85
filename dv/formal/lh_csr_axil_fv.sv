// Proof checker of lh_csr_axil: AXI4-Lite handshakes and one register access per request
module lh_csr_axil_fv
  import lh_pkg::CSR_ADDR_W;
  import lh_pkg::CSR_DATA_W;
  import lh_csr_pkg::STRB_W;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_csr_awvalid,
    input logic                  o_csr_awready,
    input logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input logic                  i_csr_wvalid,
    input logic                  o_csr_wready,
    input logic [CSR_DATA_W-1:0] i_csr_wdata,
    input logic [    STRB_W-1:0] i_csr_wstrb,
    input logic                  o_csr_bvalid,
    input logic                  i_csr_bready,
    input logic [           1:0] o_csr_bresp,
    input logic                  i_csr_arvalid,
    input logic                  o_csr_arready,
    input logic [CSR_ADDR_W-1:0] i_csr_araddr,
    input logic                  o_csr_rvalid,
    input logic                  i_csr_rready,
    input logic [CSR_DATA_W-1:0] o_csr_rdata,
    input logic [           1:0] o_csr_rresp,
    input lh_csr_pkg::csr_wr_t   o_wr,
    input lh_csr_pkg::csr_rd_t   o_rd,
    input logic [CSR_DATA_W-1:0] i_rd_data,
    input logic                  awready_r,
    input logic                  wready_r,
    input logic                  arready_r,
    input logic                  aw_held_r,
    input logic                  w_held_r,
    input logic                  bvalid_r,
    input logic                  rd_decode_r,
    input logic                  rd_select_r,
    input logic                  rvalid_r,
    input logic [CSR_ADDR_W-1:0] aw_addr_r,
    input logic [CSR_DATA_W-1:0] w_data_r,
    input logic [    STRB_W-1:0] w_strb_r,
    input logic [CSR_ADDR_W-1:0] ar_addr_r,
    input logic [CSR_DATA_W-1:0] rdata_r
);

  localparam logic [1:0] OKAY = 2'b00;

  // Read phases after the AR handshake
  localparam logic [1:0] R_IDLE = 2'd0;
  localparam logic [1:0] R_DECODE = 2'd1;
  localparam logic [1:0] R_SELECT = 2'd2;
  localparam logic [1:0] R_RETURN = 2'd3;

  logic started_r = 1'b0;
  logic checking;
  logic ran_r;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  // Requests taken and not yet finished. Two bits each, so a second one is seen and not wrapped.
  logic [1:0] aw_open_r;
  logic [1:0] w_open_r;
  logic [1:0] b_open_r;
  logic [1:0] read_phase_r;

  // Address, data and strobes of the last handshakes, and the group data of the last select
  logic [CSR_ADDR_W-1:0] aw_addr_seen_r;
  logic [CSR_DATA_W-1:0] w_data_seen_r;
  logic [STRB_W-1:0] w_strb_seen_r;
  logic [CSR_ADDR_W-1:0] ar_addr_seen_r;
  logic [CSR_DATA_W-1:0] rd_data_seen_r;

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
    ran_r <= checking;
  end

  assign aw_fire = i_csr_awvalid && o_csr_awready;
  assign w_fire  = i_csr_wvalid && o_csr_wready;
  assign b_fire  = o_csr_bvalid && i_csr_bready;
  assign ar_fire = i_csr_arvalid && o_csr_arready;
  assign r_fire  = o_csr_rvalid && i_csr_rready;

  // Write side: an address and a data handshake make one register write, which makes one response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_open_r  <= '0;
      b_open_r  <= '0;
    end else begin
      aw_open_r <= aw_open_r + 2'(aw_fire) - 2'(o_wr.en);
      w_open_r  <= w_open_r + 2'(w_fire) - 2'(o_wr.en);
      b_open_r  <= b_open_r + 2'(o_wr.en) - 2'(b_fire);
    end
  end

  // Read side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_phase_r <= R_IDLE;
    end else begin
      case (read_phase_r)
        R_IDLE:   read_phase_r <= ar_fire ? R_DECODE : R_IDLE;
        R_DECODE: read_phase_r <= R_SELECT;
        R_SELECT: read_phase_r <= R_RETURN;
        default:  read_phase_r <= r_fire ? R_IDLE : R_RETURN;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_addr_seen_r <= i_csr_awaddr;
    end
    if (w_fire) begin
      w_data_seen_r <= i_csr_wdata;
      w_strb_seen_r <= i_csr_wstrb;
    end
    if (ar_fire) begin
      ar_addr_seen_r <= i_csr_araddr;
    end
    if (read_phase_r == R_SELECT) begin
      rd_data_seen_r <= i_rd_data;
    end
  end

  // Nothing offered or taken in any cycle of reset
  always_comb begin
    if (started_r && !i_rst_n) begin
      a_reset_quiet :
      assert (!o_csr_awready && !o_csr_wready && !o_csr_arready && !o_csr_bvalid && !o_csr_rvalid);
    end
  end

  always_comb begin
    if (checking) begin
      // One write at a time, and a handshake only with room for it
      a_aw_one : assert (3'(aw_open_r) + 3'(b_open_r) <= 3'd1);
      a_w_one : assert (3'(w_open_r) + 3'(b_open_r) <= 3'd1);
      a_aw_room : assert (!o_csr_awready || (aw_open_r == '0 && b_open_r == '0));
      a_w_room : assert (!o_csr_wready || (w_open_r == '0 && b_open_r == '0));

      // The register write comes exactly when both handshakes are in, with their address, data and strobes
      a_wr_when : assert (o_wr.en == (aw_open_r == 2'd1 && w_open_r == 2'd1));
      if (o_wr.en) begin
        a_wr_addr : assert (o_wr.addr == aw_addr_seen_r);
        a_wr_data : assert (o_wr.data == w_data_seen_r);
        a_wr_strb : assert (o_wr.strb == w_strb_seen_r);
      end

      // BVALID is high exactly while a performed write waits for its response, so it holds until taken
      a_b_exact : assert (o_csr_bvalid == (b_open_r == 2'd1));
      a_bresp : assert (o_csr_bresp == OKAY);

      // One read at a time. The groups see its address in the cycle after AR, and R returns their data of
      // the cycle after that, held until taken.
      a_ar_room : assert (!o_csr_arready || read_phase_r == R_IDLE);
      a_rd_when : assert (o_rd.en == (read_phase_r == R_DECODE));
      if (o_rd.en) begin
        a_rd_addr : assert (o_rd.addr == ar_addr_seen_r);
      end
      a_r_exact : assert (o_csr_rvalid == (read_phase_r == R_RETURN));
      if (o_csr_rvalid) begin
        a_rdata : assert (o_csr_rdata == rd_data_seen_r);
      end
      a_rresp : assert (o_csr_rresp == OKAY);

      // An idle channel is ready from the second cycle out of reset, so a lone request never waits
      if (ran_r) begin
        a_aw_ready_idle : assert (o_csr_awready || aw_open_r != '0 || b_open_r != '0);
        a_w_ready_idle : assert (o_csr_wready || w_open_r != '0 || b_open_r != '0);
        a_ar_ready_idle : assert (o_csr_arready || read_phase_r != R_IDLE);
      end

      // Induction: the unit's state and held words agree with the checker's
      a_aw_held : assert (aw_held_r == (aw_open_r == 2'd1));
      a_w_held : assert (w_held_r == (w_open_r == 2'd1));
      a_bvalid_r : assert (bvalid_r == (b_open_r == 2'd1));
      a_decode_r : assert (rd_decode_r == (read_phase_r == R_DECODE));
      a_select_r : assert (rd_select_r == (read_phase_r == R_SELECT));
      a_rvalid_r : assert (rvalid_r == (read_phase_r == R_RETURN));
      a_awready_r : assert (!awready_r || (aw_open_r == '0 && b_open_r == '0));
      a_wready_r : assert (!wready_r || (w_open_r == '0 && b_open_r == '0));
      a_arready_r : assert (!arready_r || read_phase_r == R_IDLE);
      if (aw_open_r != '0) begin
        a_aw_addr_r : assert (aw_addr_r == aw_addr_seen_r);
      end
      if (w_open_r != '0) begin
        a_w_data_r : assert (w_data_r == w_data_seen_r && w_strb_r == w_strb_seen_r);
      end
      if (read_phase_r == R_DECODE) begin
        a_ar_addr_r : assert (ar_addr_r == ar_addr_seen_r);
      end
      if (read_phase_r == R_RETURN) begin
        a_rdata_r : assert (rdata_r == rd_data_seen_r);
      end
    end
  end

  always_comb begin
    if (checking) begin
      c_aw_first : cover (aw_fire && !w_fire && w_open_r == '0);
      c_w_first : cover (w_fire && !aw_fire && aw_open_r == '0);
      c_both : cover (aw_fire && w_fire);
      c_b_stalled : cover (o_csr_bvalid && !i_csr_bready && ran_r && b_open_r == 2'd1 && !o_wr.en);
      c_b_taken : cover (b_fire);
      c_r_stalled : cover (o_csr_rvalid && !i_csr_rready);
      c_r_taken : cover (r_fire);
      c_read_in_write : cover (r_fire && b_fire);
    end
  end

endmodule

bind lh_csr_axil lh_csr_axil_fv u_fv (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_csr_awvalid(i_csr_awvalid),
    .o_csr_awready(o_csr_awready),
    .i_csr_awaddr (i_csr_awaddr),
    .i_csr_wvalid (i_csr_wvalid),
    .o_csr_wready (o_csr_wready),
    .i_csr_wdata  (i_csr_wdata),
    .i_csr_wstrb  (i_csr_wstrb),
    .o_csr_bvalid (o_csr_bvalid),
    .i_csr_bready (i_csr_bready),
    .o_csr_bresp  (o_csr_bresp),
    .i_csr_arvalid(i_csr_arvalid),
    .o_csr_arready(o_csr_arready),
    .i_csr_araddr (i_csr_araddr),
    .o_csr_rvalid (o_csr_rvalid),
    .i_csr_rready (i_csr_rready),
    .o_csr_rdata  (o_csr_rdata),
    .o_csr_rresp  (o_csr_rresp),
    .o_wr         (o_wr),
    .o_rd         (o_rd),
    .i_rd_data    (i_rd_data),
    .awready_r    (awready_r),
    .wready_r     (wready_r),
    .arready_r    (arready_r),
    .aw_held_r    (aw_held_r),
    .w_held_r     (w_held_r),
    .bvalid_r     (bvalid_r),
    .rd_decode_r  (rd_decode_r),
    .rd_select_r  (rd_select_r),
    .rvalid_r     (rvalid_r),
    .aw_addr_r    (aw_addr_r),
    .w_data_r     (w_data_r),
    .w_strb_r     (w_strb_r),
    .ar_addr_r    (ar_addr_r),
    .rdata_r      (rdata_r)
);
