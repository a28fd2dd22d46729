// SECDED decoder for the code of mg_secded_enc.
// The syndrome names the Hamming position of a single flipped bit and the
// overall parity tells one flip from two. A syndrome past the last used
// position with odd parity can only come from three or more flips, so we
// report it as uncorrectable.
module mg_secded_dec (
    code,
    data,
    single_err,
    double_err
);
  parameter DATA_W = 16;

  `include "mg_func.vh"

  localparam CHECK_W = mg_secded_checks(DATA_W);
  localparam HAMMING_W = CHECK_W - 1;
  localparam CODE_W = DATA_W + CHECK_W;

  input [CODE_W-1:0] code;
  output [DATA_W-1:0] data;
  output single_err;
  output double_err;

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

  localparam [HAMMING_W-1:0] LAST = data_position(DATA_W - 1);

  wire [DATA_W-1:0] raw = code[DATA_W-1:0];
  wire [HAMMING_W-1:0] stored = code[DATA_W+:HAMMING_W];
  wire [HAMMING_W-1:0] syndrome;
  wire parity_err = ^code;
  wire [DATA_W-1:0] flip;

  genvar i;
  genvar j;
  generate
    for (j = 0; j < HAMMING_W; j = j + 1) begin : g_syndrome
      localparam [DATA_W-1:0] MASK = check_mask(j);
      assign syndrome[j] = stored[j] ^ (^(raw & MASK));
    end

    for (i = 0; i < DATA_W; i = i + 1) begin : g_flip
      localparam [HAMMING_W-1:0] POSITION = data_position(i);
      assign flip[i] = parity_err && (syndrome == POSITION);
    end
  endgenerate

  // classify, a perfect code has no unused syndromes
  wire in_range;

  generate
    if (LAST == {HAMMING_W{1'b1}}) begin : g_perfect
      assign in_range = 1'b1;
    end else begin : g_shortened
      assign in_range = syndrome <= LAST;
    end
  endgenerate

  assign data = raw ^ flip;
  assign single_err = parity_err && in_range;
  assign double_err = parity_err ? !in_range : (syndrome != {HAMMING_W{1'b0}});

endmodule
