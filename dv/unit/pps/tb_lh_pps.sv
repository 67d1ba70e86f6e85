// Testbench harness of lh_pps behind its register group: clock, flattened ports and cycle watchdog
module tb_lh_pps;
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_pps_pkg::*;

  localparam int WATCHDOG_CYCLES = 600_000;

  logic               clk;
  logic               rst_n;

  // Time bus and unit inputs, driven field by field
  logic        [47:0] bus_sec;
  logic        [31:0] bus_ns;
  logic        [15:0] bus_subns;
  logic        [ 3:0] bus_epoch;
  logic               bus_sec_edge;
  logic               bus_stepped;
  logic        [39:0] addend;
  logic               locked;
  logic               ext_event;

  // Register port
  logic               wr_en;
  logic        [15:0] wr_addr;
  logic        [31:0] wr_data;
  logic        [ 3:0] wr_strb;
  logic               rd_en;
  logic        [15:0] rd_addr;
  logic        [31:0] rd_data;

  tod_bus_t           tod;
  csr_wr_t            wr;
  csr_rd_t            rd;
  pps_cfg_t           cfg;
  pps_sts_t           sts;
  logic               pps;

  // Configuration and status, flattened
  logic               cfg_enable;
  logic               cfg_lock_gate;
  logic        [11:0] cfg_lead;
  logic        [31:0] cfg_width;
  logic               cfg_evt_enable;
  logic               cfg_evt_pop;
  logic               sts_pulse;
  logic               sts_locked;
  logic        [47:0] sts_last_sec;
  logic               sts_evt_valid;
  logic        [ 4:0] sts_evt_level;
  logic        [47:0] sts_evt_sec;
  logic        [31:0] sts_evt_ns;
  logic        [15:0] sts_evt_subns;
  logic        [ 3:0] sts_evt_epoch;
  logic        [31:0] sts_cnt_pulses;
  logic        [31:0] sts_cnt_events;
  logic        [31:0] sts_cnt_overflow;
  logic               sts_evt_event;
  logic               sts_evt_overflow;

  int unsigned        cycles;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  always_comb begin
    tod.now.sec   = bus_sec;
    tod.now.ns    = bus_ns;
    tod.now.subns = bus_subns;
    tod.epoch     = bus_epoch;
    tod.sec_edge  = bus_sec_edge;
    tod.stepped   = bus_stepped;
    wr.en         = wr_en;
    wr.addr       = wr_addr;
    wr.data       = wr_data;
    wr.strb       = wr_strb;
    rd.en         = rd_en;
    rd.addr       = rd_addr;
  end

  lh_csr_pps u_csr (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_wr     (wr),
      .i_rd     (rd),
      .o_rd_data(rd_data),
      .o_cfg    (cfg),
      .i_sts    (sts)
  );

  lh_pps dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_tod      (tod),
      .i_addend   (addend),
      .i_cfg      (cfg),
      .i_locked   (locked),
      .i_ext_event(ext_event),
      .o_pps      (pps),
      .o_sts      (sts)
  );

  assign cfg_enable = cfg.enable;
  assign cfg_lock_gate = cfg.lock_gate;
  assign cfg_lead = cfg.lead;
  assign cfg_width = cfg.width;
  assign cfg_evt_enable = cfg.evt_enable;
  assign cfg_evt_pop = cfg.evt_pop;
  assign sts_pulse = sts.pulse;
  assign sts_locked = sts.locked;
  assign sts_last_sec = sts.last_sec;
  assign sts_evt_valid = sts.evt_valid;
  assign sts_evt_level = sts.evt_level;
  assign sts_evt_sec = sts.evt_time.sec;
  assign sts_evt_ns = sts.evt_time.ns;
  assign sts_evt_subns = sts.evt_time.subns;
  assign sts_evt_epoch = sts.evt_epoch;
  assign sts_cnt_pulses = sts.cnt_pulses;
  assign sts_cnt_events = sts.cnt_events;
  assign sts_cnt_overflow = sts.cnt_overflow;
  assign sts_evt_event = sts.evt_event;
  assign sts_evt_overflow = sts.evt_overflow;

  // Cycle watchdog over the whole run
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

endmodule
