// Behavioural 1R1W RAM for simulation, read-first, output held between reads
module mg_ram_1r1w (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);
  parameter ADDR_W = 8;
  parameter DATA_W = 8;

  localparam DEPTH = 1 << ADDR_W;

  input clk;
  input rd_en;
  input [ADDR_W-1:0] rd_addr;
  output [DATA_W-1:0] rd_data;
  input wr_en;
  input [ADDR_W-1:0] wr_addr;
  input [DATA_W-1:0] wr_data;

  // The testbench flips bits here to inject memory errors.
  reg [DATA_W-1:0] mem[0:DEPTH-1]  /* verilator public_flat_rw */;
  reg [DATA_W-1:0] rd_word;

  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  always @(posedge clk) begin
    if (rd_en) rd_word <= mem[rd_addr];
  end

  assign rd_data = rd_word;

endmodule
