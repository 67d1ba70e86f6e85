// Descriptor prefetch: one single-beat read per ring entry into an 8-entry cache in ring order.
// A cache entry is reserved when its read is issued, so the R channel is always accepted. Each
// descriptor is checked on arrival and marked bad when its buffer is misaligned or too short.
module lh_rec_dma_fetch (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_running,
    input  logic                                 i_clear,
    input  logic [       lh_pkg::AXI_ADDR_W-1:0] i_ring_base,
    input  logic [lh_rec_dma_pkg::RING_HI_W-1:0] i_ring_hi_inc,
    input  logic [                         15:0] i_ring_mask,
    input  logic [                         15:0] i_tail,
    input  logic                                 i_tail_wr,
    // AR and R channels
    output logic                                 o_axi_arvalid,
    input  logic                                 i_axi_arready,
    output logic [       lh_pkg::AXI_ADDR_W-1:0] o_axi_araddr,
    input  logic                                 i_axi_rvalid,
    output logic                                 o_axi_rready,
    input  logic [       lh_pkg::AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [                          1:0] i_axi_rresp,
    input  logic                                 i_axi_rlast,
    // Cache head
    output logic                                 o_head_valid,
    output logic [       lh_pkg::AXI_ADDR_W-1:0] o_head_addr,
    output logic [                         31:0] o_head_length,
    output logic                                 o_head_irq,
    output logic                                 o_head_bad,
    input  logic                                 i_head_pop,
    // Errors and state
    output logic                                 o_rerr,
    output logic [       lh_pkg::AXI_ADDR_W-1:0] o_rerr_addr,
    output logic [                          1:0] o_rerr_resp,
    output logic                                 o_idle
);

  import lh_pkg::*;
  import lh_rec_dma_pkg::desc_addr;

  localparam int CACHE_DEPTH = DESC_CACHE_DEPTH;
  localparam int CACHE_PTR_W = $clog2(CACHE_DEPTH);
  localparam int CACHE_COUNT_W = $clog2(CACHE_DEPTH + 1);

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [31:0]           length;
    logic                  irq;
    logic                  bad;
  } entry_t;

  entry_t cache_r[CACHE_DEPTH];
  logic [CACHE_PTR_W-1:0] cache_wr_r;
  logic [CACHE_PTR_W-1:0] cache_rd_r;
  logic [CACHE_COUNT_W-1:0] cache_count_r;
  logic [CACHE_COUNT_W-1:0] inflight_r;
  logic [15:0] fetch_idx_r;
  logic [15:0] resp_idx_r;
  logic [15:0] tail_r;
  logic ar_valid_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;

  logic ar_free;
  logic ar_issue;
  logic r_fire;
  logic r_ok;
  logic cache_push;
  logic cache_pop;
  // Only the address, length and control words of a descriptor are read
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t new_entry;

  // Read issue
  assign ar_free = !ar_valid_r || i_axi_arready;
  assign ar_issue = i_running && ar_free && (fetch_idx_r != tail_r)
      && ((int'(cache_count_r) + int'(inflight_r)) < CACHE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_issue) begin
      ar_valid_r <= 1'b1;
    end else if (i_axi_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_issue) begin
      ar_addr_r <= desc_addr(i_ring_base, i_ring_hi_inc, fetch_idx_r);
    end
  end

  assign o_axi_arvalid = ar_valid_r && i_rst_n;
  assign o_axi_araddr = ar_addr_r;

  // Response check
  assign o_axi_rready = 1'b1;
  assign r_fire = i_axi_rvalid;
  assign r_ok = (i_axi_rresp == 2'b00);
  assign desc = desc_t'(i_axi_rdata);
  assign cache_push = r_fire && r_ok && i_running;

  always_comb begin
    new_entry.addr = desc.addr;
    new_entry.length = desc.length;
    new_entry.irq = desc.control[DESC_CTRL_IRQ];
    new_entry.bad = (desc.addr[7:0] != '0) || (desc.length[7:0] != '0)
        || (desc.length < 32'(BUF_MIN_BYTES));
  end

  always_ff @(posedge i_clk) begin
    if (cache_push) begin
      cache_r[cache_wr_r] <= new_entry;
    end
  end

  // Cache and ring pointers
  assign cache_pop = i_head_pop && (cache_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cache_wr_r    <= '0;
      cache_rd_r    <= '0;
      cache_count_r <= '0;
      inflight_r    <= '0;
      fetch_idx_r   <= '0;
      resp_idx_r    <= '0;
      tail_r        <= '0;
    end else begin
      if (cache_push) begin
        cache_wr_r <= cache_wr_r + 1'b1;
      end
      if (cache_pop) begin
        cache_rd_r <= cache_rd_r + 1'b1;
      end
      cache_count_r <= cache_count_r + CACHE_COUNT_W'(cache_push) - CACHE_COUNT_W'(cache_pop);
      inflight_r <= inflight_r + CACHE_COUNT_W'(ar_issue) - CACHE_COUNT_W'(r_fire);
      if (ar_issue) begin
        fetch_idx_r <= (fetch_idx_r + 1'b1) & i_ring_mask;
      end
      if (r_fire) begin
        resp_idx_r <= (resp_idx_r + 1'b1) & i_ring_mask;
      end
      if (i_tail_wr) begin
        tail_r <= i_tail & i_ring_mask;
      end
    end
  end

  assign o_head_valid = (cache_count_r != '0);
  assign o_head_addr = cache_r[cache_rd_r].addr;
  assign o_head_length = cache_r[cache_rd_r].length;
  assign o_head_irq = cache_r[cache_rd_r].irq;
  assign o_head_bad = cache_r[cache_rd_r].bad;

  // Read errors, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rerr <= 1'b0;
    end else begin
      o_rerr <= r_fire && !r_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire && !r_ok) begin
      o_rerr_addr <= desc_addr(i_ring_base, i_ring_hi_inc, resp_idx_r);
      o_rerr_resp <= i_axi_rresp;
    end
  end

  assign o_idle = !ar_valid_r && (inflight_r == '0);

`ifndef SYNTHESIS
  // Every response answers a read in flight, one beat each
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_axi_rvalid |-> (inflight_r != '0));
  a_r_single :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_axi_rvalid |-> i_axi_rlast);

  // Reservations cover the cache
  a_cache_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      (int'(cache_count_r) + int'(inflight_r)) <= CACHE_DEPTH);

  // AR held stable until accepted
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_rst_n && o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ));
`endif

endmodule
