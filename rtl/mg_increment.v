// Wide +1 with a prefix-AND carry per bit. Yosys maps a plain add of a
// constant to a ripple chain, which does not fit a 45-bit tick in one cycle.
module mg_increment (
    value,
    sum
);
  parameter WIDTH = 45;

  input [WIDTH-1:0] value;
  output [WIDTH-1:0] sum;

  assign sum[0] = ~value[0];

  genvar index;
  generate
    for (index = 1; index < WIDTH; index = index + 1) begin : g_bit
      assign sum[index] = value[index] ^ (&value[index-1:0]);
    end
  endgenerate

endmodule
