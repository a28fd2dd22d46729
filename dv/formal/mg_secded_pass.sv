// SECDED pair reduced to its round trip, for the list proof
// No proof that uses this injects an error, and secded.sby proves the real
// pair returns the encoded data with both error flags low.
module mg_secded_enc (
    data,
    code
);
  parameter DATA_W = 16;

  `include "mg_func.vh"

  localparam CODE_W = DATA_W + mg_secded_checks(DATA_W);

  input [DATA_W-1:0] data;
  output [CODE_W-1:0] code;

  assign code = {{(CODE_W - DATA_W) {1'b0}}, data};
endmodule

module mg_secded_dec (
    code,
    data,
    single_err,
    double_err
);
  parameter DATA_W = 16;

  `include "mg_func.vh"

  localparam CODE_W = DATA_W + mg_secded_checks(DATA_W);

  input [CODE_W-1:0] code;
  output [DATA_W-1:0] data;
  output single_err;
  output double_err;

  assign data = code[DATA_W-1:0];
  assign single_err = 1'b0;
  assign double_err = 1'b0;
endmodule
