// Wide +1 with its register in the middle.
// sum is value + 1 one cycle late, as if a register followed an incrementer.
// We register each 8-bit part plus one and whether the part is all ones, and
// pick each part by the carry of the parts below after the register. ABC
// maps a prefix AND over a whole tick into a chain of wide ORs that misses
// 600 MHz, while here no path spans more than one part and a few carry flags.
module mg_registered_increment (
    clk,
    rst_n,
    te_value,
    te_sum
);
  parameter WIDTH = 45;

  localparam PART_W = 8;
  localparam PARTS = (WIDTH + PART_W - 1) / PART_W;
  localparam LAST_LSB = (PARTS - 1) * PART_W;

  input clk;
  input rst_n;
  input [WIDTH-1:0] te_value;
  output reg [WIDTH-1:0] te_sum;

  reg [WIDTH-1:PART_W] te_value_q;
  reg [WIDTH-1:0] te_plus_q;
  reg [PARTS-2:0] te_ones_q;
  reg te_carry;
  integer part;

  // Parts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_value_q <= {(WIDTH - PART_W) {1'b0}};
      te_plus_q  <= {{(WIDTH - 1) {1'b0}}, 1'b1};
      te_ones_q  <= {(PARTS - 1) {1'b0}};
    end else begin
      te_value_q <= te_value[WIDTH-1:PART_W];
      for (part = 0; part < PARTS - 1; part = part + 1) begin
        te_plus_q[part*PART_W+:PART_W] <= te_value[part*PART_W+:PART_W] + 1'b1;
        te_ones_q[part] <= &te_value[part*PART_W+:PART_W];
      end
      te_plus_q[WIDTH-1:LAST_LSB] <= te_value[WIDTH-1:LAST_LSB] + 1'b1;
    end
  end

  // Carries
  always @(*) begin
    te_sum[PART_W-1:0] = te_plus_q[PART_W-1:0];
    te_carry = te_ones_q[0];
    for (part = 1; part < PARTS - 1; part = part + 1) begin
      te_sum[part*PART_W+:PART_W] = te_carry ? te_plus_q[part*PART_W+:PART_W] : te_value_q[part*PART_W+:PART_W];
      te_carry = te_carry & te_ones_q[part];
    end
    te_sum[WIDTH-1:LAST_LSB] = te_carry ? te_plus_q[WIDTH-1:LAST_LSB] : te_value_q[WIDTH-1:LAST_LSB];
  end

endmodule
