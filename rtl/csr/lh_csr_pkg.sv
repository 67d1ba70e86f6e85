// Register block internal types and helpers
package lh_csr_pkg;

  import lh_pkg::CSR_ADDR_W;
  import lh_pkg::CSR_DATA_W;

  localparam int STRB_W = CSR_DATA_W / 8;

  // Write request from the bus front end, one cycle per accepted write
  typedef struct packed {
    logic                  en;
    logic [CSR_ADDR_W-1:0] addr;
    logic [CSR_DATA_W-1:0] data;
    logic [STRB_W-1:0]     strb;
  } csr_wr_t;

  // Read request, one cycle per accepted read
  typedef struct packed {
    logic                  en;
    logic [CSR_ADDR_W-1:0] addr;
  } csr_rd_t;

  typedef logic [CSR_DATA_W-1:0] csr_word_t;

  // Peer delay frame counters of the transmitter shown in the peer delay group: Pdelay_Req, Pdelay_Resp and
  // Pdelay_Resp_Follow_Up frames sent, and peer delay frames abandoned
  localparam int TX_PD_CNT_WORDS = 4;

  // Byte lanes with strobe low keep their old value
  function automatic csr_word_t merge_bytes(input csr_word_t old_value, input csr_word_t new_value,
                                            input logic [STRB_W-1:0] strb);
    csr_word_t merged;
    for (int lane = 0; lane < STRB_W; lane++) begin
      merged[lane*8+:8] = strb[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // Bits written as one by a write, for write-one-to-clear and pulse fields
  function automatic csr_word_t ones_written(input csr_word_t value, input logic [STRB_W-1:0] strb);
    csr_word_t ones;
    for (int lane = 0; lane < STRB_W; lane++) begin
      ones[lane*8+:8] = strb[lane] ? value[lane*8+:8] : 8'h00;
    end
    return ones;
  endfunction

  // Write of one word address. Only the enable and the word address bits of the request take part.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic write_hit(input csr_wr_t wr, input logic [CSR_ADDR_W-1:0] addr);
    return wr.en && (wr.addr[CSR_ADDR_W-1:2] == addr[CSR_ADDR_W-1:2]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
