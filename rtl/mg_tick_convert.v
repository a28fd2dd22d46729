// Expiry to tick conversion for the front end.
// We convert the expiry's offset from the edge of a reference tick instead of
// the full 64-bit time, which keeps the reciprocal multiply to eighteen 16x8
// partial products. The front end passes cur and its edge, so the far flags
// are decided against cur. The pipeline has a fixed latency of eight cycles
// and carries the event fields alongside, so events leave it in arrival order.
module mg_tick_convert (
    clk,
    rst_n,
    fe_conv_valid_s0,
    fe_conv_expiry_s0,
    fe_conv_now_s0,
    fe_conv_edge_s0,
    fe_conv_payload_s0,
    fe_conv_valid,
    fe_conv_tick,
    fe_conv_far_pos,
    fe_conv_far_neg,
    fe_conv_payload
);
  parameter NODE_AW = 16;
  parameter L0_BITS = 8;
  parameter L1_BITS = 6;
  parameter L2_BITS = 6;
  parameter L3_BITS = 6;
  parameter POOL_BITS = 6;
  parameter SESS_BITS = 3;
  parameter DATE_BITS = 5;
  parameter WIN_BITS = 5;
  parameter PAYLOAD_W = 1;

  // Each unit uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Magnitude a of the offset (rounded up for a positive offset) is exact
  // below 2^MAG_BITS ns, about 78 hours. Beyond that only the sign is kept.
  localparam MAG_BITS = 48;
  localparam LOW_W = 32;
  localparam HIGH_W = TIME_W - LOW_W;

  // floor(a / 10^6) = floor((a >> 6) / 15625), and b = a >> 6 < 2^42.
  // With RECIP = ceil(2^54 / 15625) = 0x10C_6F7A_0B5F, RECIP * 15625 - 2^54
  // is 2391, and b * 2391 < 2^42 * 2^12 = 2^54 for every b < 2^42. So
  // b * RECIP / 2^54 exceeds b / 15625 by less than 1/15625 and its floor is
  // exactly floor(b / 15625). dv/unit/convert checks this at the boundaries.
  localparam B_W = MAG_BITS - 6;
  localparam RECIP_SHIFT = 54;
  localparam [47:0] RECIP = 48'h010C_6F7A_0B5F;
  localparam PRODUCTS = 18;
  localparam PP_W = 24;
  localparam PROD_W = 83;
  localparam Q_W = PROD_W - RECIP_SHIFT;
  localparam SEG0_W = 28;
  localparam SEG1_LSB = SEG0_W;
  localparam SEG1_W = RECIP_SHIFT - SEG0_W;
  localparam TICK_LOW_W = Q_W;
  localparam TICK_HIGH_W = TICK_W - TICK_LOW_W;
  localparam [33:0] ROUND_UP = 34'd1000000;
  localparam SPLIT_W = 15;

  input clk;
  input rst_n;
  input fe_conv_valid_s0;
  input [TIME_W-1:0] fe_conv_expiry_s0;
  input [TICK_W-1:0] fe_conv_now_s0;
  input [TIME_W-1:0] fe_conv_edge_s0;
  input [PAYLOAD_W-1:0] fe_conv_payload_s0;
  output fe_conv_valid;
  output [TICK_W-1:0] fe_conv_tick;
  output fe_conv_far_pos;
  output fe_conv_far_neg;
  output [PAYLOAD_W-1:0] fe_conv_payload;

  // Both Q_W-bit adds are split in two halves with the upper half computed
  // for either carry, because a single ripple over Q_W bits misses 600 MHz
  // at the slow corner.
  function [Q_W:0] split_add;
    input [Q_W-1:0] a;
    input [Q_W-1:0] b;
    input carry_in;
    reg [SPLIT_W:0] low;
    reg [Q_W-SPLIT_W:0] high_plain;
    reg [Q_W-SPLIT_W:0] high_carry;
    begin
      low = {1'b0, a[SPLIT_W-1:0]} + {1'b0, b[SPLIT_W-1:0]} + {{SPLIT_W{1'b0}}, carry_in};
      high_plain = {1'b0, a[Q_W-1:SPLIT_W]} + {1'b0, b[Q_W-1:SPLIT_W]};
      high_carry = {1'b0, a[Q_W-1:SPLIT_W]} + {1'b0, b[Q_W-1:SPLIT_W]} + 1'b1;
      split_add = {low[SPLIT_W] ? high_carry : high_plain, low[SPLIT_W-1:0]};
    end
  endfunction

  function [2*PROD_W-1:0] csa;
    input [PROD_W-1:0] a;
    input [PROD_W-1:0] b;
    input [PROD_W-1:0] c;
    begin
      csa = {(a & b | a & c | b & c) << 1, a ^ b ^ c};
    end
  endfunction

  reg [7:0] fe_valid_q;
  reg [PAYLOAD_W-1:0] fe_payload_s1;
  reg [PAYLOAD_W-1:0] fe_payload_s2;
  reg [PAYLOAD_W-1:0] fe_payload_s3;
  reg [PAYLOAD_W-1:0] fe_payload_s4;
  reg [PAYLOAD_W-1:0] fe_payload_s5;
  reg [PAYLOAD_W-1:0] fe_payload_s6;
  reg [PAYLOAD_W-1:0] fe_payload_s7;
  reg [PAYLOAD_W-1:0] fe_payload_s8;
  reg [TICK_W-1:0] fe_now_s1;
  reg [TICK_W-1:0] fe_now_s2;
  reg [TICK_W-1:0] fe_now_s3;
  reg [TICK_W-1:0] fe_now_s4;
  reg [TICK_W-1:0] fe_now_s5;
  reg [TICK_W-1:0] fe_now_s6;
  reg [TICK_W-1:0] fe_now_s7;

  // now_high +- 1, ready one stage ahead of the final add
  wire [TICK_HIGH_W-1:0] fe_now_inc_s6;
  wire [TICK_HIGH_W-1:0] fe_now_dec_s6;
  reg [TICK_HIGH_W-1:0] fe_now_inc_s7;
  reg [TICK_HIGH_W-1:0] fe_now_dec_s7;

  mg_increment #(
      .WIDTH(TICK_HIGH_W)
  ) u_now_increment (
      .value(fe_now_s6[TICK_W-1:TICK_LOW_W]),
      .sum  (fe_now_inc_s6)
  );

  mg_increment #(
      .WIDTH(TICK_HIGH_W)
  ) u_now_decrement (
      .value(~fe_now_s6[TICK_W-1:TICK_LOW_W]),
      .sum  (fe_now_dec_s6)
  );
  reg [6:0] fe_far_q;
  reg [6:0] fe_neg_q;

  // s1: low halves of p = e - edge + 999999 and n = edge - e
  reg [LOW_W+1:6] fe_pos_low_s1;
  reg [LOW_W:6] fe_neg_low_s1;
  reg [HIGH_W-1:0] fe_expiry_high_s1;
  reg [HIGH_W-1:0] fe_edge_high_s1;

  // The low six bits only carry into the sum because a is divided by 64.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_W+1:0] fe_pos_low = {2'b00, fe_conv_expiry_s0[LOW_W-1:0]} +
    {2'b00, ~fe_conv_edge_s0[LOW_W-1:0]} + ROUND_UP;
  wire [LOW_W:0] fe_neg_low = {1'b0, fe_conv_edge_s0[LOW_W-1:0]} +
    {1'b0, ~fe_conv_expiry_s0[LOW_W-1:0]} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (fe_conv_valid_s0) begin
      fe_pos_low_s1 <= fe_pos_low[LOW_W+1:6];
      fe_neg_low_s1 <= fe_neg_low[LOW_W:6];
      fe_expiry_high_s1 <= fe_conv_expiry_s0[TIME_W-1:LOW_W];
      fe_edge_high_s1 <= fe_conv_edge_s0[TIME_W-1:LOW_W];
      fe_now_s1 <= fe_conv_now_s0;
      fe_payload_s1 <= fe_conv_payload_s0;
    end
  end

  // s2: high halves, sign and magnitude
  reg [B_W-1:0] fe_b_s2;

  wire [HIGH_W:0] fe_pos_high = {1'b0, fe_expiry_high_s1} + {1'b1, ~fe_edge_high_s1} +
    {{(HIGH_W - 1) {1'b0}}, fe_pos_low_s1[LOW_W+1:LOW_W]};
  wire [HIGH_W:0] fe_neg_high = {1'b0, fe_edge_high_s1} + {1'b1, ~fe_expiry_high_s1} +
    {{HIGH_W{1'b0}}, fe_neg_low_s1[LOW_W]};
  wire fe_offset_neg = ~fe_neg_high[HIGH_W];
  wire [TIME_W:6] fe_mag = fe_offset_neg ?
    {fe_neg_high, fe_neg_low_s1[LOW_W-1:6]} :
    {fe_pos_high, fe_pos_low_s1[LOW_W-1:6]};

  always @(posedge clk) begin
    if (fe_valid_q[0]) begin
      fe_b_s2 <= fe_mag[MAG_BITS-1:6];
      fe_far_q[0] <= |fe_mag[TIME_W:MAG_BITS];
      fe_neg_q[0] <= fe_offset_neg;
      fe_now_s2 <= fe_now_s1;
      fe_payload_s2 <= fe_payload_s1;
    end
  end

  // s3: partial products, each of a 16-bit slice of b and a byte of RECIP
  reg [PRODUCTS*PP_W-1:0] fe_pp_s3;

  wire [3*16-1:0] fe_b_slices = {{(48 - B_W) {1'b0}}, fe_b_s2};

  genvar slice;
  genvar piece;
  genvar half;
  generate
    for (slice = 0; slice < 3; slice = slice + 1) begin : g_slice
      for (piece = 0; piece < 3; piece = piece + 1) begin : g_piece
        for (half = 0; half < 2; half = half + 1) begin : g_half
          localparam INDEX = (slice * 3 + piece) * 2 + half;
          localparam [7:0] FACTOR = RECIP[16*piece+8*half+:8];
          always @(posedge clk) begin
            if (fe_valid_q[1]) begin
              fe_pp_s3[INDEX*PP_W+:PP_W] <= fe_b_slices[16*slice+:16] * FACTOR;
            end
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (fe_valid_q[1]) begin
      fe_far_q[1] <= fe_far_q[0];
      fe_neg_q[1] <= fe_neg_q[0];
      fe_now_s3 <= fe_now_s2;
      fe_payload_s3 <= fe_payload_s2;
    end
  end

  // s4: carry-save reduction of the eighteen products to two, in six levels
  reg [PROD_W-1:0] fe_sum_s4;
  reg [PROD_W-1:0] fe_carry_s4;
  wire [18*PROD_W-1:0] fe_level0;
  wire [12*PROD_W-1:0] fe_level1;
  wire [8*PROD_W-1:0] fe_level2;
  wire [6*PROD_W-1:0] fe_level3;
  wire [4*PROD_W-1:0] fe_level4;
  wire [3*PROD_W-1:0] fe_level5;
  wire [2*PROD_W-1:0] fe_level6;

  generate
    for (slice = 0; slice < 3; slice = slice + 1) begin : g_term_slice
      for (piece = 0; piece < 3; piece = piece + 1) begin : g_term_piece
        for (half = 0; half < 2; half = half + 1) begin : g_term_half
          localparam INDEX = (slice * 3 + piece) * 2 + half;
          localparam SHIFT = 16 * (slice + piece) + 8 * half;
          wire [PROD_W-1:0] fe_product = {{(PROD_W - PP_W) {1'b0}}, fe_pp_s3[INDEX*PP_W+:PP_W]};
          assign fe_level0[INDEX*PROD_W+:PROD_W] = fe_product << SHIFT;
        end
      end
    end
  endgenerate

  genvar triple1;
  generate
    for (triple1 = 0; triple1 < 6; triple1 = triple1 + 1) begin : g_level1
      assign fe_level1[2*triple1*PROD_W+:2*PROD_W] = csa(
          fe_level0[3*triple1*PROD_W+:PROD_W],
          fe_level0[(3*triple1+1)*PROD_W+:PROD_W],
          fe_level0[(3*triple1+2)*PROD_W+:PROD_W]
      );
    end
  endgenerate

  genvar triple2;
  generate
    for (triple2 = 0; triple2 < 4; triple2 = triple2 + 1) begin : g_level2
      assign fe_level2[2*triple2*PROD_W+:2*PROD_W] = csa(
          fe_level1[3*triple2*PROD_W+:PROD_W],
          fe_level1[(3*triple2+1)*PROD_W+:PROD_W],
          fe_level1[(3*triple2+2)*PROD_W+:PROD_W]
      );
    end
  endgenerate

  genvar triple3;
  generate
    for (triple3 = 0; triple3 < 2; triple3 = triple3 + 1) begin : g_level3
      assign fe_level3[2*triple3*PROD_W+:2*PROD_W] = csa(
          fe_level2[3*triple3*PROD_W+:PROD_W],
          fe_level2[(3*triple3+1)*PROD_W+:PROD_W],
          fe_level2[(3*triple3+2)*PROD_W+:PROD_W]
      );
    end
  endgenerate
  assign fe_level3[4*PROD_W+:2*PROD_W] = fe_level2[6*PROD_W+:2*PROD_W];

  genvar triple4;
  generate
    for (triple4 = 0; triple4 < 2; triple4 = triple4 + 1) begin : g_level4
      assign fe_level4[2*triple4*PROD_W+:2*PROD_W] = csa(
          fe_level3[3*triple4*PROD_W+:PROD_W],
          fe_level3[(3*triple4+1)*PROD_W+:PROD_W],
          fe_level3[(3*triple4+2)*PROD_W+:PROD_W]
      );
    end
  endgenerate

  genvar triple5;
  generate
    for (triple5 = 0; triple5 < 1; triple5 = triple5 + 1) begin : g_level5
      assign fe_level5[2*triple5*PROD_W+:2*PROD_W] = csa(
          fe_level4[3*triple5*PROD_W+:PROD_W],
          fe_level4[(3*triple5+1)*PROD_W+:PROD_W],
          fe_level4[(3*triple5+2)*PROD_W+:PROD_W]
      );
    end
  endgenerate
  assign fe_level5[2*PROD_W+:1*PROD_W] = fe_level4[3*PROD_W+:1*PROD_W];

  genvar triple6;
  generate
    for (triple6 = 0; triple6 < 1; triple6 = triple6 + 1) begin : g_level6
      assign fe_level6[2*triple6*PROD_W+:2*PROD_W] = csa(
          fe_level5[3*triple6*PROD_W+:PROD_W],
          fe_level5[(3*triple6+1)*PROD_W+:PROD_W],
          fe_level5[(3*triple6+2)*PROD_W+:PROD_W]
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (fe_valid_q[2]) begin
      fe_sum_s4 <= fe_level6[PROD_W-1:0];
      fe_carry_s4 <= fe_level6[2*PROD_W-1:PROD_W];
      fe_far_q[2] <= fe_far_q[1];
      fe_neg_q[2] <= fe_neg_q[1];
      fe_now_s4 <= fe_now_s3;
      fe_payload_s4 <= fe_payload_s3;
    end
  end

  // s5 to s7: final add in three segments, keeping only the quotient bits
  reg fe_seg0_carry_s5;
  reg [PROD_W-SEG1_LSB-1:0] fe_sum_s5;
  reg [PROD_W-SEG1_LSB-1:0] fe_carry_s5;
  reg fe_seg1_carry_s6;
  reg [Q_W-1:0] fe_sum_s6;
  reg [Q_W-1:0] fe_carry_s6;
  reg [Q_W-1:0] fe_quotient_s7;

  wire [SEG0_W:0] fe_seg0 = {1'b0, fe_sum_s4[SEG0_W-1:0]} + {1'b0, fe_carry_s4[SEG0_W-1:0]};
  wire [SEG1_W:0] fe_seg1 = {1'b0, fe_sum_s5[SEG1_W-1:0]} + {1'b0, fe_carry_s5[SEG1_W-1:0]} +
    {{SEG1_W{1'b0}}, fe_seg0_carry_s5};
  // The quotient is below 2^Q_W, so its add has no carry out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Q_W:0] fe_quotient_sum = split_add(fe_sum_s6, fe_carry_s6, fe_seg1_carry_s6);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Q_W-1:0] fe_quotient = fe_quotient_sum[Q_W-1:0];

  always @(posedge clk) begin
    if (fe_valid_q[3]) begin
      fe_seg0_carry_s5 <= fe_seg0[SEG0_W];
      fe_sum_s5 <= fe_sum_s4[PROD_W-1:SEG1_LSB];
      fe_carry_s5 <= fe_carry_s4[PROD_W-1:SEG1_LSB];
      fe_far_q[3] <= fe_far_q[2];
      fe_neg_q[3] <= fe_neg_q[2];
      fe_now_s5 <= fe_now_s4;
      fe_payload_s5 <= fe_payload_s4;
    end
    if (fe_valid_q[4]) begin
      fe_seg1_carry_s6 <= fe_seg1[SEG1_W];
      fe_sum_s6 <= fe_sum_s5[PROD_W-SEG1_LSB-1:SEG1_W];
      fe_carry_s6 <= fe_carry_s5[PROD_W-SEG1_LSB-1:SEG1_W];
      fe_far_q[4] <= fe_far_q[3];
      fe_neg_q[4] <= fe_neg_q[3];
      fe_now_s6 <= fe_now_s5;
      fe_payload_s6 <= fe_payload_s5;
    end
    if (fe_valid_q[5]) begin
      fe_quotient_s7 <= fe_quotient;
      fe_far_q[5] <= fe_far_q[4];
      fe_neg_q[5] <= fe_neg_q[4];
      fe_now_s7 <= fe_now_s6;
      fe_now_inc_s7 <= fe_now_inc_s6;
      fe_now_dec_s7 <= ~fe_now_dec_s6;
      fe_payload_s7 <= fe_payload_s6;
    end
  end

  // s8: tick = now +- quotient, high part chosen from now_high and now_high +- 1
  reg [TICK_W-1:0] fe_tick_s8;

  wire fe_sub = fe_neg_q[5];
  wire [TICK_LOW_W:0] fe_tick_low = split_add(
      fe_now_s7[TICK_LOW_W-1:0], fe_quotient_s7 ^ {Q_W{fe_sub}}, fe_sub
  );
  wire [TICK_HIGH_W-1:0] fe_now_high = fe_now_s7[TICK_W-1:TICK_LOW_W];
  wire [TICK_HIGH_W-1:0] fe_now_high_inc = fe_now_inc_s7;
  wire [TICK_HIGH_W-1:0] fe_now_high_dec = fe_now_dec_s7;
  wire fe_low_carry = fe_tick_low[TICK_LOW_W];
  wire [TICK_HIGH_W-1:0] fe_tick_high = fe_sub ?
    (fe_low_carry ? fe_now_high : fe_now_high_dec) :
    (fe_low_carry ? fe_now_high_inc : fe_now_high);

  always @(posedge clk) begin
    if (fe_valid_q[6]) begin
      fe_tick_s8 <= {fe_tick_high, fe_tick_low[TICK_LOW_W-1:0]};
      fe_far_q[6] <= fe_far_q[5];
      fe_neg_q[6] <= fe_neg_q[5];
      fe_payload_s8 <= fe_payload_s7;
    end
  end

  // stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_q <= 8'd0;
    end else begin
      fe_valid_q <= {fe_valid_q[6:0], fe_conv_valid_s0};
    end
  end

  assign fe_conv_valid = fe_valid_q[7];
  assign fe_conv_tick = fe_tick_s8;
  assign fe_conv_far_pos = fe_far_q[6] & ~fe_neg_q[6];
  assign fe_conv_far_neg = fe_far_q[6] & fe_neg_q[6];
  assign fe_conv_payload = fe_payload_s8;

endmodule
