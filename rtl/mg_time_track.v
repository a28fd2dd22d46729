// Time to tick tracker.
// We follow floor(time_ns / 10^6) without a divider by stepping the tick and its
// edge in nanoseconds by constant multiples of 10^6. Each pass takes the
// difference to the sampled time and adds the largest step of the form
// m * 4^j ticks that fits, so a step of n ticks settles in about log4(n)
// passes of four cycles. A single tick forward is taken two stages early,
// which shows a normal edge three cycles after time_ns crosses it.
module mg_time_track (
    clk,
    rst_n,
    time_ns,
    te_now_tick,
    te_edge_ns,
    te_now_lower,
    te_time_locked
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

  // Every unit includes the whole shared set and uses a part of it.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Step table
  localparam DIGIT_BITS = 2;
  localparam DIGIT_MAX = (1 << DIGIT_BITS) - 1;
  localparam DIGITS = (TICK_W + DIGIT_BITS - 1) / DIGIT_BITS;
  localparam STEPS = DIGITS * DIGIT_MAX;
  localparam WIDE_W = TIME_W + 16;
  localparam HALF_W = TIME_W / 2;
  localparam TICK_HALF_W = TICK_W / 2;
  localparam PART_W = 8;
  localparam PARTS = TIME_W / PART_W;

  // Times past the last tick that TICK_W holds are clamped, so te_now_tick_q
  // saturates instead of wrapping. With TICK_W of 45 every 64-bit time fits.
  localparam [WIDE_W-1:0] TICK_LIMIT_NS = ({{(WIDE_W - 1) {1'b0}}, 1'b1} << TICK_W) *
    NS_PER_TICK - 1;
  localparam [WIDE_W-1:0] TIME_MAX_NS = {{(WIDE_W - TIME_W) {1'b0}}, {TIME_W{1'b1}}};
  localparam CLAMP = (TICK_LIMIT_NS < TIME_MAX_NS);
  localparam [WIDE_W-1:0] TIME_LIMIT_WIDE = CLAMP ? TICK_LIMIT_NS : TIME_MAX_NS;
  localparam [TIME_W-1:0] TIME_LIMIT = TIME_LIMIT_WIDE[TIME_W-1:0];
  localparam [TIME_W-1:0] TICK_NS = NS_PER_TICK;

  input clk;
  input rst_n;
  input [TIME_W-1:0] time_ns;
  output [TICK_W-1:0] te_now_tick;
  output [TIME_W-1:0] te_edge_ns;
  output te_now_lower;
  output reg te_time_locked;

  // Add split into halves with a carry-select upper half
  function [TIME_W-1:0] time_add;
    input [TIME_W-1:0] a;
    input [TIME_W-1:0] b;
    input carry_in;
    reg [  HALF_W:0] low;
    reg [HALF_W-1:0] high_plain;
    reg [HALF_W-1:0] high_carry;
    begin
      low = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]} + {{HALF_W{1'b0}}, carry_in};
      high_plain = a[TIME_W-1:HALF_W] + b[TIME_W-1:HALF_W];
      high_carry = a[TIME_W-1:HALF_W] + b[TIME_W-1:HALF_W] + 1'b1;
      time_add = {low[HALF_W] ? high_carry : high_plain, low[HALF_W-1:0]};
    end
  endfunction

  function [TICK_W-1:0] tick_add;
    input [TICK_W-1:0] a;
    input [TICK_W-1:0] b;
    input carry_in;
    reg [TICK_HALF_W:0] low;
    reg [TICK_W-TICK_HALF_W-1:0] high_plain;
    reg [TICK_W-TICK_HALF_W-1:0] high_carry;
    begin
      low = {1'b0, a[TICK_HALF_W-1:0]} + {1'b0, b[TICK_HALF_W-1:0]} +
        {{TICK_HALF_W{1'b0}}, carry_in};
      high_plain = a[TICK_W-1:TICK_HALF_W] + b[TICK_W-1:TICK_HALF_W];
      high_carry = a[TICK_W-1:TICK_HALF_W] + b[TICK_W-1:TICK_HALF_W] + 1'b1;
      tick_add = {low[TICK_HALF_W] ? high_carry : high_plain, low[TICK_HALF_W-1:0]};
    end
  endfunction

  reg [TIME_W-1:0] te_time_s0;
  reg [TIME_W-1:0] te_edge_ns_q;
  reg [TICK_W-1:0] te_now_tick_q;

  reg te_valid_s1;
  reg te_down_s1;
  reg [TIME_W-1:0] te_mag_s1;
  reg [PARTS*(PART_W+1)-1:0] te_edge_plain_s1;
  reg [PARTS*(PART_W+1)-1:0] te_edge_carry_s1;
  wire [TICK_W-1:0] te_tick_up_s1;

  reg te_valid_s2;
  reg te_down_s2;
  reg [STEPS-1:0] te_high_gt_s2;
  reg [STEPS-1:0] te_high_eq_s2;
  reg [STEPS-1:0] te_low_ge_s2;

  reg te_valid_s3;
  reg te_down_s3;
  reg [TIME_W-1:0] te_step_ns_s3;
  reg [TICK_W-1:0] te_step_tick_s3;

  // Sampled time
  wire [TIME_W-1:0] te_time_clamped;

  generate
    if (CLAMP) begin : g_clamp
      assign te_time_clamped = (time_ns > TIME_LIMIT) ? TIME_LIMIT : time_ns;
    end else begin : g_no_clamp
      assign te_time_clamped = time_ns;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_time_s0 <= {TIME_W{1'b0}};
    end else begin
      te_time_s0 <= te_time_clamped;
    end
  end

  // Difference to the edge, as a magnitude
  wire [HALF_W:0] te_diff_low = {1'b0, te_time_s0[HALF_W-1:0]} - {1'b0, te_edge_ns_q[HALF_W-1:0]};
  wire [HALF_W:0] te_diff_high_plain = {1'b0, te_time_s0[TIME_W-1:HALF_W]} -
    {1'b0, te_edge_ns_q[TIME_W-1:HALF_W]};
  wire [HALF_W:0] te_diff_high_borrow = {1'b0, te_time_s0[TIME_W-1:HALF_W]} -
    {1'b0, te_edge_ns_q[TIME_W-1:HALF_W]} - 1'b1;
  wire [HALF_W:0] te_diff_high = te_diff_low[HALF_W] ? te_diff_high_borrow : te_diff_high_plain;
  wire te_diff_down = te_diff_high[HALF_W];
  wire [TIME_W-1:0] te_diff = {te_diff_high[HALF_W-1:0], te_diff_low[HALF_W-1:0]};

  // Below the edge we step on edge - 1 - time, which is the complement of the
  // difference. Its last step is always a single tick down.
  wire [TIME_W-1:0] te_diff_mag = te_diff_down ? ~te_diff : te_diff;

  // Step constants and their compare halves
  wire [STEPS*TIME_W-1:0] te_step_ns;
  wire [STEPS*TICK_W-1:0] te_step_tick;
  wire [STEPS-1:0] te_high_gt;
  wire [STEPS-1:0] te_high_eq;
  wire [STEPS-1:0] te_low_ge;

  genvar digit;
  genvar multiple;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      for (multiple = 1; multiple <= DIGIT_MAX; multiple = multiple + 1) begin : g_multiple
        localparam INDEX = digit * DIGIT_MAX + multiple - 1;
        localparam [WIDE_W-1:0] MULTIPLE_WIDE = multiple;
        localparam [WIDE_W-1:0] TICKS = MULTIPLE_WIDE << (DIGIT_BITS * digit);
        localparam [WIDE_W-1:0] NS_WIDE = TICKS * NS_PER_TICK;
        localparam [TIME_W-1:0] NS = NS_WIDE[TIME_W-1:0];
        localparam REACHABLE = (NS_WIDE <= TIME_LIMIT_WIDE);

        assign te_step_ns[INDEX*TIME_W+:TIME_W]   = NS;
        assign te_step_tick[INDEX*TICK_W+:TICK_W] = TICKS[TICK_W-1:0];
        if (REACHABLE) begin : g_reachable
          assign te_high_gt[INDEX] = te_mag_s1[TIME_W-1:HALF_W] > NS[TIME_W-1:HALF_W];
          assign te_high_eq[INDEX] = te_mag_s1[TIME_W-1:HALF_W] == NS[TIME_W-1:HALF_W];
          if (NS[HALF_W-1:0] == {HALF_W{1'b0}}) begin : g_low_zero
            assign te_low_ge[INDEX] = 1'b1;
          end else begin : g_low
            assign te_low_ge[INDEX] = te_mag_s1[HALF_W-1:0] >= NS[HALF_W-1:0];
          end
        end else begin : g_unreachable
          assign te_high_gt[INDEX] = 1'b0;
          assign te_high_eq[INDEX] = 1'b0;
          assign te_low_ge[INDEX]  = 1'b0;
        end
      end
    end
  endgenerate

  // Single tick up, decided one pass stage early
  wire te_one_up = te_high_gt[0] | (te_high_eq[0] & te_low_ge[0]);
  wire te_two_up = te_high_gt[1] | (te_high_eq[1] & te_low_ge[1]);
  wire te_fast_up = te_valid_s1 & ~te_down_s1 & te_one_up & ~te_two_up;
  wire te_general_s1 = te_valid_s1 & (te_down_s1 | te_two_up);

  // Largest step that fits
  wire [STEPS-1:0] te_fits = te_high_gt_s2 | (te_high_eq_s2 & te_low_ge_s2);
  wire [STEPS-1:0] te_largest = te_fits & ~{1'b0, te_fits[STEPS-1:1]};
  wire [STEPS-1:0] te_pick = (te_down_s2 & ~te_fits[0]) ? {{(STEPS - 1) {1'b0}}, 1'b1} : te_largest;

  reg [TIME_W-1:0] te_pick_ns;
  reg [TICK_W-1:0] te_pick_tick;
  integer step;
  always @(*) begin
    te_pick_ns   = {TIME_W{1'b0}};
    te_pick_tick = {TICK_W{1'b0}};
    for (step = 0; step < STEPS; step = step + 1) begin
      if (te_pick[step]) begin
        te_pick_ns   = te_pick_ns | te_step_ns[step*TIME_W+:TIME_W];
        te_pick_tick = te_pick_tick | te_step_tick[step*TICK_W+:TICK_W];
      end
    end
  end

  // Single tick edge. The 64-bit add of one tick does not fit in a cycle, so
  // we register the sum of each 8-bit part for both carry-ins and resolve the
  // carries after the register.
  reg [PARTS*(PART_W+1)-1:0] te_edge_part_plain;
  reg [PARTS*(PART_W+1)-1:0] te_edge_part_carry;
  reg [TIME_W-1:0] te_edge_up_s1;
  reg te_edge_up_carry;
  integer part;

  always @(*) begin
    for (part = 0; part < PARTS; part = part + 1) begin
      te_edge_part_plain[part*(PART_W+1)+:PART_W+1] = {1'b0, te_edge_ns_q[part*PART_W+:PART_W]} +
        {1'b0, TICK_NS[part*PART_W+:PART_W]};
      te_edge_part_carry[part*(PART_W+1)+:PART_W+1] = {1'b0, te_edge_ns_q[part*PART_W+:PART_W]} +
        {1'b0, TICK_NS[part*PART_W+:PART_W]} + {{PART_W{1'b0}}, 1'b1};
    end
  end

  always @(*) begin
    te_edge_up_carry = 1'b0;
    for (part = 0; part < PARTS; part = part + 1) begin
      te_edge_up_s1[part*PART_W+:PART_W] = te_edge_up_carry ?
        te_edge_carry_s1[part*(PART_W+1)+:PART_W] : te_edge_plain_s1[part*(PART_W+1)+:PART_W];
      te_edge_up_carry = te_edge_up_carry ? te_edge_carry_s1[part*(PART_W+1)+PART_W] :
        te_edge_plain_s1[part*(PART_W+1)+PART_W];
    end
  end

  // Next tick, which is registered in parts like the edge
  mg_registered_increment #(
      .WIDTH(TICK_W)
  ) u_tick_increment (
      .clk(clk),
      .rst_n(rst_n),
      .te_value(te_now_tick_q),
      .te_sum(te_tick_up_s1)
  );

  // Pass pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_valid_s1 <= 1'b0;
      te_down_s1 <= 1'b0;
      te_mag_s1 <= {TIME_W{1'b0}};
      te_edge_plain_s1 <= {PARTS * (PART_W + 1) {1'b0}};
      te_edge_carry_s1 <= {PARTS * (PART_W + 1) {1'b0}};
      te_valid_s2 <= 1'b0;
      te_down_s2 <= 1'b0;
      te_high_gt_s2 <= {STEPS{1'b0}};
      te_high_eq_s2 <= {STEPS{1'b0}};
      te_low_ge_s2 <= {STEPS{1'b0}};
      te_valid_s3 <= 1'b0;
      te_down_s3 <= 1'b0;
      te_step_ns_s3 <= {TIME_W{1'b0}};
      te_step_tick_s3 <= {TICK_W{1'b0}};
    end else begin
      te_valid_s1 <= ~(te_fast_up | te_general_s1 | te_valid_s2 | te_valid_s3);
      te_down_s1 <= te_diff_down;
      te_mag_s1 <= te_diff_mag;
      te_edge_plain_s1 <= te_edge_part_plain;
      te_edge_carry_s1 <= te_edge_part_carry;

      te_valid_s2 <= te_general_s1;
      te_down_s2 <= te_down_s1;
      te_high_gt_s2 <= te_high_gt;
      te_high_eq_s2 <= te_high_eq;
      te_low_ge_s2 <= te_low_ge;

      te_valid_s3 <= te_valid_s2;
      te_down_s3 <= te_down_s2;
      te_step_ns_s3 <= te_down_s2 ? ~te_pick_ns : te_pick_ns;
      te_step_tick_s3 <= te_down_s2 ? ~te_pick_tick : te_pick_tick;
    end
  end

  // Tick and edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_edge_ns_q  <= {TIME_W{1'b0}};
      te_now_tick_q <= {TICK_W{1'b0}};
    end else if (te_valid_s3) begin
      te_edge_ns_q  <= time_add(te_edge_ns_q, te_step_ns_s3, te_down_s3);
      te_now_tick_q <= tick_add(te_now_tick_q, te_step_tick_s3, te_down_s3);
    end else if (te_fast_up) begin
      te_edge_ns_q  <= te_edge_up_s1;
      te_now_tick_q <= te_tick_up_s1;
    end
  end

  // Converged once a pass finds no step to take
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_time_locked <= 1'b0;
    end else if (te_valid_s1) begin
      te_time_locked <= ~(te_fast_up | te_general_s1);
    end
  end

  assign te_now_tick  = te_now_tick_q;
  assign te_edge_ns   = te_edge_ns_q;
  assign te_now_lower = te_valid_s3 & te_down_s3;

endmodule
