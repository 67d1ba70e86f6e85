// Simulation model of the ASAP7 fakeregfile_64x64 macro (1R1W, 64 words of 64 bits).
// The Liberty view carries timing only, so we define the behaviour: a write merges wdata_in under
// wmask_in, a read registers the old word on the same edge, rdata_out holds while ren_in is low,
// and an unknown enable or address makes the touched words unknown.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int WORDS = 64;
  localparam int BITS = 64;

  logic [BITS-1:0] words[WORDS];

  // Write port
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < WORDS; word++) begin
        words[word] <= 'x;
      end
    end else if (wen_in) begin
      words[waddr_in] <= (words[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port
  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= words[raddr_in];
    end
  end

endmodule
