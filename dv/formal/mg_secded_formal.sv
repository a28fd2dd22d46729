// Formal harness for the SECDED encoder and decoder
module mg_secded_formal (
    clk,
    data,
    flip_a,
    flip_b,
    flips
);
  parameter DATA_W = 16;

  `include "mg_func.vh"

  localparam CODE_W = DATA_W + mg_secded_checks(DATA_W);
  localparam POS_W = $clog2(CODE_W);

  input logic clk;
  input logic [DATA_W-1:0] data;
  input logic [POS_W-1:0] flip_a;
  input logic [POS_W-1:0] flip_b;
  input logic [1:0] flips;

  wire [CODE_W-1:0] code;
  wire [CODE_W-1:0] error = (flips >= 1 ? CODE_W'(1) << flip_a : '0) |
    (flips == 2 ? CODE_W'(1) << flip_b : '0);
  wire [DATA_W-1:0] decoded;
  wire single_err;
  wire double_err;

  mg_secded_enc #(.DATA_W(DATA_W)) u_enc (
      .data(data),
      .code(code)
  );

  mg_secded_dec #(.DATA_W(DATA_W)) u_dec (
      .code      (code ^ error),
      .data      (decoded),
      .single_err(single_err),
      .double_err(double_err)
  );

  always_comb begin
    assume (flip_a < CODE_W && flip_b < CODE_W && flips != 3);
    if (flips == 2) assume (flip_a != flip_b);
  end

  a_data_at_bottom :
  assert property (@(posedge clk) code[DATA_W-1:0] == data);
  a_clean :
  assert property (@(posedge clk) flips != 0 || (decoded == data && !single_err && !double_err));
  a_single :
  assert property (@(posedge clk) flips != 1 || (decoded == data && single_err && !double_err));
  a_double :
  assert property (@(posedge clk) flips != 2 || (double_err && !single_err));

endmodule
