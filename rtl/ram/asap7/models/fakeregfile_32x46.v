// Simulation model of the ASAP7 fakeregfile_32x46 register file
module fakeregfile_32x46 (
    rdata_out,
    raddr_in,
    ren_in,
    rclk,
    wdata_in,
    waddr_in,
    wen_in,
    wmask_in,
    wclk
);
  parameter BITS = 46;
  parameter WORD_DEPTH = 32;
  parameter ADDR_WIDTH = 5;

  output reg [BITS-1:0] rdata_out;
  input [ADDR_WIDTH-1:0] raddr_in;
  input ren_in;
  input rclk;
  input [BITS-1:0] wdata_in;
  input [ADDR_WIDTH-1:0] waddr_in;
  input wen_in;
  input [BITS-1:0] wmask_in;
  input wclk;

  reg [BITS-1:0] mem[0:WORD_DEPTH-1];
  wire [BITS-1:0] unknown = {BITS{1'bx}};

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  // We treat the read port as undefined after an edge without ren_in, as the
  // platform's own model does, and in the bits being written when a read
  // meets a write to the same row. Both return unknown bits, so a wrapper
  // that relies on either shows up. The collision check assumes that rclk
  // and wclk are the same clock.
  always @(posedge rclk) begin
    if (!ren_in) rdata_out <= unknown;
    else if (wen_in && waddr_in == raddr_in)
      rdata_out <= (mem[raddr_in] & ~wmask_in) | (unknown & wmask_in);
    else rdata_out <= mem[raddr_in];
  end

endmodule
