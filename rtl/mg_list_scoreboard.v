// In-flight link scoreboard.
// We keep the target list of every LINK and MOVE for SB_DEPTH cycles counting
// its issue cycle, as a range of lists, and flag a requested range that meets
// any of them. A MOVE enters as its whole destination level and narrows to
// its destination slot once S2 has decoded it.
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
    le_move_valid_s2,
    le_move_list_s2,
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

  // Entry that the S2 MOVE occupies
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
  input le_move_valid_s2;
  input [LIST_W-1:0] le_move_list_s2;
  output le_sb_hit;

  reg [ENTRIES-1:0] le_sb_valid;
  reg [ENTRIES*LIST_W-1:0] le_sb_lo;
  reg [ENTRIES*LIST_W-1:0] le_sb_hi;

  // New entry at issue
  wire le_push_link = le_fe_grant & (fe_op_code == LOP_LINK);
  wire le_push_move = le_te_grant & (te_op_code == LOP_MOVE);
  reg [LIST_W-1:0] le_push_lo;
  reg [LIST_W-1:0] le_push_hi;

  always @(*) begin
    if (le_push_link) begin
      le_push_lo = fe_op_list;
      le_push_hi = fe_op_list;
    end else if (te_op_list >= L3_FIRST) begin
      le_push_lo = L2_FIRST;
      le_push_hi = L2_LAST;
    end else if (te_op_list >= L2_FIRST) begin
      le_push_lo = L1_FIRST;
      le_push_hi = L1_LAST;
    end else begin
      le_push_lo = L0_FIRST;
      le_push_hi = L0_LAST;
    end
  end

  // Age the history by one cycle
  integer age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      le_sb_valid <= {ENTRIES{1'b0}};
      le_sb_lo <= {ENTRIES * LIST_W{1'b0}};
      le_sb_hi <= {ENTRIES * LIST_W{1'b0}};
    end else begin
      le_sb_valid[0] <= le_push_link | le_push_move;
      le_sb_lo[0+:LIST_W] <= le_push_lo;
      le_sb_hi[0+:LIST_W] <= le_push_hi;
      for (age = 1; age < ENTRIES; age = age + 1) begin
        le_sb_valid[age] <= le_sb_valid[age-1];
        le_sb_lo[age*LIST_W+:LIST_W] <= le_sb_lo[(age-1)*LIST_W+:LIST_W];
        le_sb_hi[age*LIST_W+:LIST_W] <= le_sb_hi[(age-1)*LIST_W+:LIST_W];
      end
      if (le_move_valid_s2) begin
        le_sb_lo[(MOVE_SLOT+1)*LIST_W+:LIST_W] <= le_move_list_s2;
        le_sb_hi[(MOVE_SLOT+1)*LIST_W+:LIST_W] <= le_move_list_s2;
      end
    end
  end

  // Range overlap
  reg le_hit;
  integer slot;
  always @(*) begin
    le_hit = 1'b0;
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      if (le_sb_valid[slot] && (le_sb_lo[slot*LIST_W+:LIST_W] <= te_op_chk_hi) &&
          (le_sb_hi[slot*LIST_W+:LIST_W] >= te_op_chk_lo)) begin
        le_hit = 1'b1;
      end
    end
  end

  assign le_sb_hit = le_hit;

endmodule
