// SECDED encoder, extended Hamming code with the data bits at the bottom.
// Data bit i takes the i-th Hamming position that is not a power of two
// (3, 5, 6, 7, 9, ...), so check bit j covers every data bit whose position
// has bit j set. The word is {overall parity, Hamming checks, data}.
module mg_secded_enc (
    data,
    code
);
  parameter DATA_W = 16;

  `include "mg_func.vh"

  localparam CHECK_W = mg_secded_checks(DATA_W);
  localparam HAMMING_W = CHECK_W - 1;
  localparam CODE_W = DATA_W + CHECK_W;

  input [DATA_W-1:0] data;
  output [CODE_W-1:0] code;

  // Hamming position of data bit index
  function [HAMMING_W-1:0] data_position;
    input integer index;
    integer position;
    integer seen;
    begin
      position = 2;
      seen = -1;
      while (seen < index) begin
        position = position + 1;
        if ((position & (position - 1)) != 0) seen = seen + 1;
      end
      data_position = position[HAMMING_W-1:0];
    end
  endfunction

  // data bits covered by check bit
  function [DATA_W-1:0] check_mask;
    input integer check;
    integer index;
    reg [HAMMING_W-1:0] position;
    begin
      check_mask = {DATA_W{1'b0}};
      for (index = 0; index < DATA_W; index = index + 1) begin
        position = data_position(index) >> check;
        check_mask[index] = (position & {{(HAMMING_W - 1) {1'b0}}, 1'b1}) != {HAMMING_W{1'b0}};
      end
    end
  endfunction

  wire [HAMMING_W-1:0] check_bits;

  genvar j;
  generate
    for (j = 0; j < HAMMING_W; j = j + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = check_mask(j);
      assign check_bits[j] = ^(data & MASK);
    end
  endgenerate

  assign code = {^{check_bits, data}, check_bits, data};

endmodule
