// Wide +1 with a log-depth prefix AND of the low bits.
// Yosys shares the terms of a plain per-bit reduce and chains them, so we
// build the prefix in explicit levels. ABC can still map a wide prefix into
// a chain of ORs, and a full tick uses mg_registered_increment instead.
module mg_increment (
    value,
    sum
);
  parameter WIDTH = 45;

  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  input [WIDTH-1:0] value;
  output [WIDTH-1:0] sum;

  // Prefix levels
  wire [WIDTH-1:0] prefix[0:LEVELS];

  assign prefix[0] = value;

  genvar level;
  genvar index;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      for (index = 0; index < WIDTH; index = index + 1) begin : g_bit
        if (index >= (1 << (level - 1))) begin : g_join
          assign prefix[level][index] = prefix[level-1][index] &
            prefix[level-1][index-(1<<(level-1))];
        end else begin : g_pass
          assign prefix[level][index] = prefix[level-1][index];
        end
      end
    end
  endgenerate

  // Sum
  assign sum[0] = ~value[0];

  generate
    for (index = 1; index < WIDTH; index = index + 1) begin : g_sum
      assign sum[index] = value[index] ^ prefix[LEVELS][index-1];
    end
  endgenerate

endmodule
