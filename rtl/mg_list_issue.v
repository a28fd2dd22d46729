// Issue stage S0 of the list pipeline. We select the granted requestor's
// operation onto the S0 fields. A POP or MOVE that chains takes its node from
// the last next word read for the same requestor, straight from the
// uncorrected word while the previous drain sits in S2.
module mg_list_issue (
    clk,
    rst_n,
    le_fe_grant,
    le_te_grant,
    le_em_grant,
    le_au_grant,
    fe_op_code,
    fe_op_node,
    fe_op_gen,
    fe_op_list,
    fe_op_class,
    fe_op_key,
    fe_op_pair,
    fe_op_amend,
    te_op_code,
    te_op_node,
    te_op_list,
    te_op_chain,
    em_op_code,
    em_op_node,
    em_op_gen,
    em_op_list,
    em_op_chain,
    au_op_code,
    au_op_node,
    au_op_list,
    au_op_step,
    le_valid_s2,
    le_src_s2,
    le_code_s2,
    le_raw_next_s2,
    le_valid_s0,
    le_src_s0,
    le_code_s0,
    le_node_s0,
    le_gen_s0,
    le_list_s0,
    le_class_s0,
    le_key_s0,
    le_pair_s0,
    le_amend_s0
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

  input clk;
  input rst_n;

  // grants and granted requests
  input le_fe_grant;
  input le_te_grant;
  input le_em_grant;
  input le_au_grant;
  input [LOP_W-1:0] fe_op_code;
  input [NODE_AW-1:0] fe_op_node;
  input [GEN_W-1:0] fe_op_gen;
  input [LIST_W-1:0] fe_op_list;
  input [CLASS_W-1:0] fe_op_class;
  input [KEY_W-1:0] fe_op_key;
  input fe_op_pair;
  input fe_op_amend;
  input [LOP_W-1:0] te_op_code;
  input [NODE_AW-1:0] te_op_node;
  input [LIST_W-1:0] te_op_list;
  input te_op_chain;
  input [LOP_W-1:0] em_op_code;
  input [NODE_AW-1:0] em_op_node;
  input [GEN_W-1:0] em_op_gen;
  input [LIST_W-1:0] em_op_list;
  input em_op_chain;
  input [LOP_W-1:0] au_op_code;
  input [NODE_AW-1:0] au_op_node;
  input [LIST_W-1:0] au_op_list;
  input [CLASS_W-1:0] au_op_step;

  // drain at S2 and its raw next word
  input le_valid_s2;
  input [SRC_W-1:0] le_src_s2;
  input [LOP_W-1:0] le_code_s2;
  input [NODE_AW-1:0] le_raw_next_s2;

  // S0 fields
  output le_valid_s0;
  output reg [SRC_W-1:0] le_src_s0;
  output reg [LOP_W-1:0] le_code_s0;
  output reg [NODE_AW-1:0] le_node_s0;
  output reg [GEN_W-1:0] le_gen_s0;
  output reg [LIST_W-1:0] le_list_s0;
  output reg [CLASS_W-1:0] le_class_s0;
  output reg [KEY_W-1:0] le_key_s0;
  output reg le_pair_s0;
  output reg le_amend_s0;

  reg [NODE_AW-1:0] le_cascade_chain;
  reg [NODE_AW-1:0] le_emit_chain;

  // Chain heads
  // S5 rejects a wrong chained head.
  wire le_drain_s2 = le_valid_s2 & ((le_code_s2 == LOP_POP) | (le_code_s2 == LOP_MOVE));
  wire le_cascade_drain_s2 = le_drain_s2 & (le_src_s2 == SRC_TE);
  wire le_emit_drain_s2 = le_drain_s2 & (le_src_s2 == SRC_EM);
  wire [NODE_AW-1:0] le_cascade_head = le_cascade_drain_s2 ? le_raw_next_s2 : le_cascade_chain;
  wire [NODE_AW-1:0] le_emit_head = le_emit_drain_s2 ? le_raw_next_s2 : le_emit_chain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      le_cascade_chain <= {NODE_AW{1'b0}};
      le_emit_chain <= {NODE_AW{1'b0}};
    end else begin
      if (le_cascade_drain_s2) begin
        le_cascade_chain <= le_raw_next_s2;
      end
      if (le_emit_drain_s2) begin
        le_emit_chain <= le_raw_next_s2;
      end
    end
  end

  // Requestor select
  assign le_valid_s0 = le_fe_grant | le_te_grant | le_em_grant | le_au_grant;

  always @(*) begin
    le_src_s0   = SRC_FE;
    le_code_s0  = LOP_NOP;
    le_node_s0  = {NODE_AW{1'b0}};
    le_gen_s0   = {GEN_W{1'b0}};
    le_list_s0  = {LIST_W{1'b0}};
    le_class_s0 = {CLASS_W{1'b0}};
    le_key_s0   = {KEY_W{1'b0}};
    le_pair_s0  = 1'b0;
    le_amend_s0 = 1'b0;
    if (le_fe_grant) begin
      le_code_s0  = fe_op_code;
      le_node_s0  = fe_op_node;
      le_gen_s0   = fe_op_gen;
      le_list_s0  = fe_op_list;
      le_class_s0 = fe_op_class;
      le_key_s0   = fe_op_key;
      le_pair_s0  = fe_op_pair;
      le_amend_s0 = fe_op_amend;
    end
    if (le_te_grant) begin
      le_src_s0  = SRC_TE;
      le_code_s0 = te_op_code;
      le_node_s0 = te_op_chain ? le_cascade_head : te_op_node;
      le_list_s0 = te_op_list;
    end
    if (le_em_grant) begin
      le_src_s0  = SRC_EM;
      le_code_s0 = em_op_code;
      le_node_s0 = em_op_chain ? le_emit_head : em_op_node;
      le_gen_s0  = em_op_gen;
      le_list_s0 = em_op_list;
    end
    if (le_au_grant) begin
      le_src_s0   = SRC_AU;
      le_code_s0  = au_op_code;
      le_node_s0  = au_op_node;
      le_list_s0  = au_op_list;
      le_class_s0 = au_op_step;
    end
  end

endmodule
