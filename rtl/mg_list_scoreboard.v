// In-flight link scoreboard.
// We keep the target list of every LINK and MOVE for SB_DEPTH cycles counting
// its issue cycle, as a range of lists, and flag a requested range that meets
// any of them. A MOVE enters as its whole destination level and narrows to
// its destination slot once P2 has decoded it.
module mg_list_scoreboard (
    clk,
    rst_n,
    le_fe_grant,
    fe_op_code,
    fe_op_list,
    le_te_grant,
    te_op_code,
    te_op_list,
    te_op_chk_lo,
    te_op_chk_hi,
    le_move_valid_p2,
    le_move_list_p2,
    le_sb_hit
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

  // The issue cycle itself never needs a register, because the requestor
  // that asks for a check cannot be granted in the cycle of the LINK or MOVE.
  localparam ENTRIES = SB_DEPTH - 1;

  // Entry that the P2 MOVE occupies
  localparam MOVE_SLOT = 1;

  localparam [LIST_W-1:0] L0_FIRST = LIST_L0_BASE;
  localparam [LIST_W-1:0] L0_LAST = LIST_L1_BASE - 1;
  localparam [LIST_W-1:0] L1_FIRST = LIST_L1_BASE;
  localparam [LIST_W-1:0] L1_LAST = LIST_L2_BASE - 1;
  localparam [LIST_W-1:0] L2_FIRST = LIST_L2_BASE;
  localparam [LIST_W-1:0] L2_LAST = LIST_L3_BASE - 1;
  localparam [LIST_W-1:0] L3_FIRST = LIST_L3_BASE;

  input clk;
  input rst_n;
  input le_fe_grant;
  input [LOP_W-1:0] fe_op_code;
  input [LIST_W-1:0] fe_op_list;
  input le_te_grant;
  input [LOP_W-1:0] te_op_code;
  input [LIST_W-1:0] te_op_list;
  input [LIST_W-1:0] te_op_chk_lo;
  input [LIST_W-1:0] te_op_chk_hi;
  input le_move_valid_p2;
  input [LIST_W-1:0] le_move_list_p2;
  output le_sb_hit;

  reg [ENTRIES-1:0] sb_valid;
  reg [ENTRIES*LIST_W-1:0] sb_lo;
  reg [ENTRIES*LIST_W-1:0] sb_hi;

  // New entry at issue
  wire push_link = le_fe_grant & (fe_op_code == LOP_LINK);
  wire push_move = le_te_grant & (te_op_code == LOP_MOVE);
  reg [LIST_W-1:0] push_lo;
  reg [LIST_W-1:0] push_hi;

  always @(*) begin
    if (push_link) begin
      push_lo = fe_op_list;
      push_hi = fe_op_list;
    end else if (te_op_list >= L3_FIRST) begin
      push_lo = L2_FIRST;
      push_hi = L2_LAST;
    end else if (te_op_list >= L2_FIRST) begin
      push_lo = L1_FIRST;
      push_hi = L1_LAST;
    end else begin
      push_lo = L0_FIRST;
      push_hi = L0_LAST;
    end
  end

  // Age the history by one cycle
  integer age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_valid <= {ENTRIES{1'b0}};
      sb_lo <= {ENTRIES * LIST_W{1'b0}};
      sb_hi <= {ENTRIES * LIST_W{1'b0}};
    end else begin
      sb_valid[0] <= push_link | push_move;
      sb_lo[0+:LIST_W] <= push_lo;
      sb_hi[0+:LIST_W] <= push_hi;
      for (age = 1; age < ENTRIES; age = age + 1) begin
        sb_valid[age] <= sb_valid[age-1];
        sb_lo[age*LIST_W+:LIST_W] <= sb_lo[(age-1)*LIST_W+:LIST_W];
        sb_hi[age*LIST_W+:LIST_W] <= sb_hi[(age-1)*LIST_W+:LIST_W];
      end
      if (le_move_valid_p2) begin
        sb_lo[(MOVE_SLOT+1)*LIST_W+:LIST_W] <= le_move_list_p2;
        sb_hi[(MOVE_SLOT+1)*LIST_W+:LIST_W] <= le_move_list_p2;
      end
    end
  end

  // Range overlap
  reg hit;
  integer slot;
  always @(*) begin
    hit = 1'b0;
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      if (sb_valid[slot] && (sb_lo[slot*LIST_W+:LIST_W] <= te_op_chk_hi) &&
          (sb_hi[slot*LIST_W+:LIST_W] >= te_op_chk_lo)) begin
        hit = 1'b1;
      end
    end
  end

  assign le_sb_hit = hit;

endmodule
