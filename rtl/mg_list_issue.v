// Issue stage P0 of the list pipeline. We select the granted requestor's
// operation onto the P0 fields. A POP or MOVE that chains takes its node from
// the last next word read for the same requestor, straight from the
// uncorrected word while the previous drain sits in P2.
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
    valid_p2,
    src_p2,
    code_p2,
    ns_raw_next,
    valid_p0,
    src_p0,
    code_p0,
    node_p0,
    gen_p0,
    list_p0,
    class_p0,
    key_p0,
    pair_p0,
    amend_p0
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

  // drain at P2 and its raw next word
  input valid_p2;
  input [SRC_W-1:0] src_p2;
  input [LOP_W-1:0] code_p2;
  input [NODE_AW-1:0] ns_raw_next;

  // P0 fields
  output valid_p0;
  output reg [SRC_W-1:0] src_p0;
  output reg [LOP_W-1:0] code_p0;
  output reg [NODE_AW-1:0] node_p0;
  output reg [GEN_W-1:0] gen_p0;
  output reg [LIST_W-1:0] list_p0;
  output reg [CLASS_W-1:0] class_p0;
  output reg [KEY_W-1:0] key_p0;
  output reg pair_p0;
  output reg amend_p0;

  reg [NODE_AW-1:0] cascade_chain;
  reg [NODE_AW-1:0] emit_chain;

  // Chain heads
  // P5 rejects a wrong chained head.
  wire drain_p2 = valid_p2 & ((code_p2 == LOP_POP) | (code_p2 == LOP_MOVE));
  wire cascade_drain_p2 = drain_p2 & (src_p2 == SRC_TE);
  wire emit_drain_p2 = drain_p2 & (src_p2 == SRC_EM);
  wire [NODE_AW-1:0] cascade_head = cascade_drain_p2 ? ns_raw_next : cascade_chain;
  wire [NODE_AW-1:0] emit_head = emit_drain_p2 ? ns_raw_next : emit_chain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cascade_chain <= {NODE_AW{1'b0}};
      emit_chain <= {NODE_AW{1'b0}};
    end else begin
      if (cascade_drain_p2) begin
        cascade_chain <= ns_raw_next;
      end
      if (emit_drain_p2) begin
        emit_chain <= ns_raw_next;
      end
    end
  end

  // Requestor select
  assign valid_p0 = le_fe_grant | le_te_grant | le_em_grant | le_au_grant;

  always @(*) begin
    src_p0   = SRC_FE;
    code_p0  = LOP_NOP;
    node_p0  = {NODE_AW{1'b0}};
    gen_p0   = {GEN_W{1'b0}};
    list_p0  = {LIST_W{1'b0}};
    class_p0 = {CLASS_W{1'b0}};
    key_p0   = {KEY_W{1'b0}};
    pair_p0  = 1'b0;
    amend_p0 = 1'b0;
    if (le_fe_grant) begin
      code_p0  = fe_op_code;
      node_p0  = fe_op_node;
      gen_p0   = fe_op_gen;
      list_p0  = fe_op_list;
      class_p0 = fe_op_class;
      key_p0   = fe_op_key;
      pair_p0  = fe_op_pair;
      amend_p0 = fe_op_amend;
    end
    if (le_te_grant) begin
      src_p0  = SRC_TE;
      code_p0 = te_op_code;
      node_p0 = te_op_chain ? cascade_head : te_op_node;
      list_p0 = te_op_list;
    end
    if (le_em_grant) begin
      src_p0  = SRC_EM;
      code_p0 = em_op_code;
      node_p0 = em_op_chain ? emit_head : em_op_node;
      gen_p0  = em_op_gen;
      list_p0 = em_op_list;
    end
    if (le_au_grant) begin
      src_p0   = SRC_AU;
      code_p0  = au_op_code;
      node_p0  = au_op_node;
      list_p0  = au_op_list;
      class_p0 = au_op_step;
    end
  end

endmodule
