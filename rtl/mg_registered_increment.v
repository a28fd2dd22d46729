// Wide +1 with its register in the middle.
// sum is value + 1 one cycle late, as if a register followed an incrementer.
// We register each 8-bit part plus one and whether the part is all ones, and
// pick each part by the carry of the parts below after the register. ABC
// maps a prefix AND over a whole tick into a chain of wide ORs that misses
// 600 MHz, while here no path spans more than one part and a few carry flags.
module mg_registered_increment (
    clk,
    rst_n,
    value,
    sum
);
  parameter WIDTH = 45;

  localparam PART_W = 8;
  localparam PARTS = (WIDTH + PART_W - 1) / PART_W;
  localparam LAST_LSB = (PARTS - 1) * PART_W;

  input clk;
  input rst_n;
  input [WIDTH-1:0] value;
  output reg [WIDTH-1:0] sum;

  reg [WIDTH-1:PART_W] value_q;
  reg [WIDTH-1:0] plus_q;
  reg [PARTS-2:0] ones_q;
  reg carry;
  integer part;

  // Parts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q <= {(WIDTH - PART_W) {1'b0}};
      plus_q  <= {{(WIDTH - 1) {1'b0}}, 1'b1};
      ones_q  <= {(PARTS - 1) {1'b0}};
    end else begin
      value_q <= value[WIDTH-1:PART_W];
      for (part = 0; part < PARTS - 1; part = part + 1) begin
        plus_q[part*PART_W+:PART_W] <= value[part*PART_W+:PART_W] + 1'b1;
        ones_q[part] <= &value[part*PART_W+:PART_W];
      end
      plus_q[WIDTH-1:LAST_LSB] <= value[WIDTH-1:LAST_LSB] + 1'b1;
    end
  end

  // Carries
  always @(*) begin
    sum[PART_W-1:0] = plus_q[PART_W-1:0];
    carry = ones_q[0];
    for (part = 1; part < PARTS - 1; part = part + 1) begin
      sum[part*PART_W+:PART_W] = carry ? plus_q[part*PART_W+:PART_W] : value_q[part*PART_W+:PART_W];
      carry = carry & ones_q[part];
    end
    sum[WIDTH-1:LAST_LSB] = carry ? plus_q[WIDTH-1:LAST_LSB] : value_q[WIDTH-1:LAST_LSB];
  end

endmodule
