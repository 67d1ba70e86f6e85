// Harness of the servo registers: clock, flat request fields and flat settings and status vectors
module tb_lh_csr_servo;
  import lh_pkg::*;
  import lh_csr_pkg::*;
  import lh_servo_pkg::*;

  localparam int WATCHDOG_CYCLES = 100_000;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 wr_en;
  logic        [        CSR_ADDR_W-1:0] wr_addr;
  logic        [        CSR_DATA_W-1:0] wr_data;
  logic        [            STRB_W-1:0] wr_strb;
  logic                                 rd_en;
  logic        [        CSR_ADDR_W-1:0] rd_addr;
  logic        [        CSR_DATA_W-1:0] rd_data;
  logic        [$bits(servo_cfg_t)-1:0] cfg;
  logic        [$bits(servo_sts_t)-1:0] sts;

  csr_wr_t                              wr;
  csr_rd_t                              rd;
  servo_cfg_t                           cfg_struct;

  int unsigned                          cycles;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  always_comb begin
    wr.en   = wr_en;
    wr.addr = wr_addr;
    wr.data = wr_data;
    wr.strb = wr_strb;
    rd.en   = rd_en;
    rd.addr = rd_addr;
  end

  assign cfg = cfg_struct;

  lh_csr_servo dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_wr     (wr),
      .i_rd     (rd),
      .o_rd_data(rd_data),
      .o_cfg    (cfg_struct),
      .i_sts    (servo_sts_t'(sts))
  );

  // Cycle watchdog
  always_ff @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "cycle watchdog: %0d cycles", WATCHDOG_CYCLES);
    end
  end

  initial cycles = 0;

endmodule
