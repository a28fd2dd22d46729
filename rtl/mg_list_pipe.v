// List pipeline, S0 issue to S6 write. The granted operation reads its node
// words at S1 and its list entry at S3, and every read is corrected with the
// writes of all older operations still in flight, including a write that
// lands at the edge of the read. Nothing stalls, so every stage advances every
// cycle. This module keeps the valid bits and connects the stage data
// registers, the correction stages, execute and the write record.
module mg_list_pipe (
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
    au_scrub_live,
    au_walk_prev,
    au_walk_prev_valid,
    au_walk_mark,
    au_walk_first,
    au_walk_first_valid,
    au_walk_expect,
    le_iss_valid,
    le_iss_src,
    le_iss_code,
    le_iss_list,
    le_iss_key,
    le_iss_class,
    le_move_valid_s2,
    le_move_list_s2,
    le_res_valid,
    le_res_src,
    le_res_code,
    le_res_status,
    le_res_node,
    le_res_em_node,
    le_em_order_s4,
    le_res_gen,
    le_res_class,
    le_res_key,
    le_res_list,
    le_res_head,
    le_res_count,
    le_res_last,
    le_res_mark,
    le_walk_append,
    le_walk_unlink,
    le_walk_checkout,
    le_walk_mark,
    le_walk_prev,
    le_walk_next,
    le_walk_head,
    le_walk_tail,
    le_due_push,
    le_due_list,
    le_q_valid,
    le_q_node,
    le_q_gen,
    le_q_any_gen,
    em_q_live,
    le_kill_valid,
    le_kill_node,
    le_kill_gen,
    le_kill_amend,
    le_ns_rd_en,
    le_ns_rd_node,
    ns_next_code,
    ns_prev_code,
    ns_info_code,
    le_ns_next_we,
    le_ns_next_addr,
    le_ns_next_data,
    le_ns_prev_we,
    le_ns_prev_addr,
    le_ns_prev_data,
    le_ns_info_we,
    le_ns_info_addr,
    le_ns_info_data,
    le_st_rd_en,
    le_st_rd_list,
    st_entry,
    st_sbe,
    st_dbe,
    le_st_wr_en,
    le_st_wr_list,
    le_st_wr_entry,
    le_st_wr_kind,
    le_st_wr_reg,
    st_co_valid,
    st_co_list,
    st_co_entry,
    le_st_co_we,
    le_st_co_reg,
    le_st_co_entry,
    le_corrected,
    le_uncorrectable,
    le_idle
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

  // scrubber walk state
  input au_scrub_live;
  input [NODE_AW-1:0] au_walk_prev;
  input au_walk_prev_valid;
  input au_walk_mark;
  input [NODE_AW-1:0] au_walk_first;
  input au_walk_first_valid;
  input [COUNT_W-1:0] au_walk_expect;

  // issue bus
  output le_iss_valid;
  output [SRC_W-1:0] le_iss_src;
  output [LOP_W-1:0] le_iss_code;
  output [LIST_W-1:0] le_iss_list;
  output [KEY_W-1:0] le_iss_key;
  output [CLASS_W-1:0] le_iss_class;

  // MOVE destination for the scoreboard
  output le_move_valid_s2;
  output [LIST_W-1:0] le_move_list_s2;

  // result bus
  output le_res_valid;
  output [SRC_W-1:0] le_res_src;
  output [LOP_W-1:0] le_res_code;
  output [RES_W-1:0] le_res_status;
  output [NODE_AW-1:0] le_res_node;
  output [NODE_AW-1:0] le_res_em_node;
  output reg [GEN_W+NODE_AW-1:0] le_em_order_s4;
  output [GEN_W-1:0] le_res_gen;
  output [CLASS_W-1:0] le_res_class;
  output [KEY_W-1:0] le_res_key;
  output [LIST_W-1:0] le_res_list;
  output [NODE_AW-1:0] le_res_head;
  output [COUNT_W-1:0] le_res_count;
  output le_res_last;
  output le_res_mark;

  // walk notices
  output le_walk_append;
  output le_walk_unlink;
  output le_walk_checkout;
  output le_walk_mark;
  output [NODE_AW-1:0] le_walk_prev;
  output [NODE_AW-1:0] le_walk_next;
  output le_walk_head;
  output le_walk_tail;

  // due queue and emitter
  output le_due_push;
  output [LIST_W-1:0] le_due_list;
  output le_q_valid;
  output [NODE_AW-1:0] le_q_node;
  output [GEN_W-1:0] le_q_gen;
  output le_q_any_gen;
  input em_q_live;
  output le_kill_valid;
  output [NODE_AW-1:0] le_kill_node;
  output [GEN_W-1:0] le_kill_gen;
  output le_kill_amend;

  // node store
  output le_ns_rd_en;
  output [NODE_AW-1:0] le_ns_rd_node;
  input [PTR_CODE_W-1:0] ns_next_code;
  input [PTR_CODE_W-1:0] ns_prev_code;
  input [INFO_CODE_W-1:0] ns_info_code;
  output le_ns_next_we;
  output [NODE_AW-1:0] le_ns_next_addr;
  output [NODE_AW-1:0] le_ns_next_data;
  output le_ns_prev_we;
  output [NODE_AW-1:0] le_ns_prev_addr;
  output [NODE_AW-1:0] le_ns_prev_data;
  output le_ns_info_we;
  output [NODE_AW-1:0] le_ns_info_addr;
  output [INFO_W-1:0] le_ns_info_data;

  // slot table
  output le_st_rd_en;
  output [LIST_W-1:0] le_st_rd_list;
  input [ENTRY_W-1:0] st_entry;
  input st_sbe;
  input st_dbe;
  output le_st_wr_en;
  output [LIST_W-1:0] le_st_wr_list;
  output [ENTRY_W-1:0] le_st_wr_entry;
  output [1:0] le_st_wr_kind;
  output le_st_wr_reg;
  input [CO_COUNT-1:0] st_co_valid;
  input [CO_COUNT*LIST_W-1:0] st_co_list;
  input [CO_COUNT*ENTRY_W-1:0] st_co_entry;
  output le_st_co_we;
  output le_st_co_reg;
  output [ENTRY_W-1:0] le_st_co_entry;

  // status
  output le_corrected;
  output le_uncorrectable;
  output le_idle;

  // Stage registers

  reg le_valid_s1;
  wire [LOP_W-1:0] le_code_s1;
  wire [NODE_AW-1:0] le_node_s1;

  reg le_valid_s2;
  wire [SRC_W-1:0] le_src_s2;
  wire [LOP_W-1:0] le_code_s2;
  wire [NODE_AW-1:0] le_node_s2;
  wire [LIST_W-1:0] le_list_s2;

  reg le_valid_s3;
  wire [LOP_W-1:0] le_code_s3;
  wire [NODE_AW-1:0] le_node_s3;
  wire [NODE_AW-1:0] le_next_s3;
  wire [NODE_AW-1:0] le_prev_s3;
  wire [INFO_W-1:0] le_info_s3;
  wire [2:0] le_word_sbe_s3;
  wire [2:0] le_word_dbe_s3;
  wire [LIST_W-1:0] le_entry_list_s3;

  reg le_valid_s4;
  wire [SRC_W-1:0] le_src_s4;
  wire [LOP_W-1:0] le_code_s4;
  wire [NODE_AW-1:0] le_node_s4;
  wire [LIST_W-1:0] le_list_s4;
  wire [NODE_AW-1:0] le_next_s4;
  wire [NODE_AW-1:0] le_prev_s4;
  wire [INFO_W-1:0] le_info_s4;
  wire [2:0] le_word_sbe_s4;
  wire [2:0] le_word_dbe_s4;
  wire [LIST_W-1:0] le_entry_list_s4;

  reg le_valid_s5;
  reg [NODE_AW-1:0] le_em_node_s5;
  wire [SRC_W-1:0] le_src_s5;
  wire [LOP_W-1:0] le_code_s5;
  wire [NODE_AW-1:0] le_node_s5;
  wire [GEN_W-1:0] le_gen_s5;
  wire [LIST_W-1:0] le_list_s5;
  wire [CLASS_W-1:0] le_class_s5;
  wire [KEY_W-1:0] le_key_s5;
  wire le_pair_s5;
  wire le_amend_s5;
  wire [NODE_AW-1:0] le_next_s5;
  wire [NODE_AW-1:0] le_prev_s5;
  wire [INFO_W-1:0] le_info_s5;
  wire [2:0] le_word_sbe_s5;
  wire [2:0] le_word_dbe_s5;
  wire [LIST_W-1:0] le_entry_list_s5;
  wire le_late_info_s5;
  wire [ENTRY_W-1:0] le_entry_s5;
  wire le_entry_sbe_s5;
  wire le_entry_dbe_s5;
  wire [ENTRY_W-1:0] le_source_entry_s5;

  reg le_valid_s6;

  // S6 write and retired record
  wire le_next_we_s6;
  wire [NODE_AW-1:0] le_next_addr_s6;
  wire [NODE_AW-1:0] le_next_data_s6;
  wire le_prev_we_s6;
  wire [NODE_AW-1:0] le_prev_addr_s6;
  wire [NODE_AW-1:0] le_prev_data_s6;
  wire le_info_we_s6;
  wire [NODE_AW-1:0] le_info_addr_s6;
  wire [INFO_W-1:0] le_info_data_s6;
  wire le_st_en_s6;
  wire [LIST_W-1:0] le_st_list_s6;
  wire [ENTRY_W-1:0] le_st_entry_s6;
  wire [1:0] le_st_kind_s6;
  wire le_st_reg_s6;
  wire le_co_we_s6;
  wire le_co_reg_s6;
  wire [LIST_W-1:0] le_co_list_s6;
  wire [ENTRY_W-1:0] le_co_entry_s6;
  wire le_next_we_s7;
  wire [NODE_AW-1:0] le_next_addr_s7;
  wire [NODE_AW-1:0] le_next_data_s7;
  wire le_prev_we_s7;
  wire [NODE_AW-1:0] le_prev_addr_s7;
  wire [NODE_AW-1:0] le_prev_data_s7;
  wire le_info_we_s7;
  wire [NODE_AW-1:0] le_info_addr_s7;
  wire [INFO_W-1:0] le_info_data_s7;
  wire le_st_en_s7;
  wire [LIST_W-1:0] le_st_list_s7;
  wire [ENTRY_W-1:0] le_st_entry_s7;
  wire le_co_we_s7;
  wire [LIST_W-1:0] le_co_list_s7;
  wire [ENTRY_W-1:0] le_co_entry_s7;

  reg le_pair_ok;

  // S0 issue

  wire le_valid_s0;
  wire [SRC_W-1:0] le_src_s0;
  wire [LOP_W-1:0] le_code_s0;
  wire [NODE_AW-1:0] le_node_s0;
  wire [GEN_W-1:0] le_gen_s0;
  wire [LIST_W-1:0] le_list_s0;
  wire [CLASS_W-1:0] le_class_s0;
  wire [KEY_W-1:0] le_key_s0;
  wire le_pair_s0;
  wire le_amend_s0;

  // Chained heads take the data bits of the next code word undecoded, which
  // keeps the SECDED decode off the path into S0.
  wire [NODE_AW-1:0] le_raw_next_s2 = ns_next_code[NODE_AW-1:0];

  mg_list_issue #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .le_fe_grant(le_fe_grant),
      .le_te_grant(le_te_grant),
      .le_em_grant(le_em_grant),
      .le_au_grant(le_au_grant),
      .fe_op_code(fe_op_code),
      .fe_op_node(fe_op_node),
      .fe_op_gen(fe_op_gen),
      .fe_op_list(fe_op_list),
      .fe_op_class(fe_op_class),
      .fe_op_key(fe_op_key),
      .fe_op_pair(fe_op_pair),
      .fe_op_amend(fe_op_amend),
      .te_op_code(te_op_code),
      .te_op_node(te_op_node),
      .te_op_list(te_op_list),
      .te_op_chain(te_op_chain),
      .em_op_code(em_op_code),
      .em_op_node(em_op_node),
      .em_op_gen(em_op_gen),
      .em_op_list(em_op_list),
      .em_op_chain(em_op_chain),
      .au_op_code(au_op_code),
      .au_op_node(au_op_node),
      .au_op_list(au_op_list),
      .au_op_step(au_op_step),
      .le_valid_s2(le_valid_s2),
      .le_src_s2(le_src_s2),
      .le_code_s2(le_code_s2),
      .le_raw_next_s2(le_raw_next_s2),
      .le_valid_s0(le_valid_s0),
      .le_src_s0(le_src_s0),
      .le_code_s0(le_code_s0),
      .le_node_s0(le_node_s0),
      .le_gen_s0(le_gen_s0),
      .le_list_s0(le_list_s0),
      .le_class_s0(le_class_s0),
      .le_key_s0(le_key_s0),
      .le_pair_s0(le_pair_s0),
      .le_amend_s0(le_amend_s0)
  );

  assign le_iss_valid = le_valid_s0;
  assign le_iss_src = le_src_s0;
  assign le_iss_code = le_code_s0;
  assign le_iss_list = le_list_s0;
  assign le_iss_key = le_key_s0;
  assign le_iss_class = le_class_s0;

  // S1 node read

  assign le_ns_rd_en = le_valid_s1 & ((le_code_s1 == LOP_LINK) | (le_code_s1 == LOP_UNLINK) |
    (le_code_s1 == LOP_POP) | (le_code_s1 == LOP_MOVE) | (le_code_s1 == LOP_SCRUB));
  assign le_ns_rd_node = le_node_s1;

  // S2 to S4 node correct

  wire [NODE_AW-1:0] le_next_fwd_s2;
  wire [NODE_AW-1:0] le_prev_fwd_s2;
  wire [INFO_W-1:0] le_info_fwd_s2;
  wire [2:0] le_sbe_fwd_s2;
  wire [2:0] le_dbe_fwd_s2;
  wire [LIST_W-1:0] le_entry_list_s2;
  wire [NODE_AW-1:0] le_next_fwd_s3;
  wire [NODE_AW-1:0] le_prev_fwd_s3;
  wire [INFO_W-1:0] le_info_fwd_s3;
  wire [2:0] le_sbe_fwd_s3;
  wire [2:0] le_dbe_fwd_s3;
  wire [2:0] le_hit_fwd_s3;
  wire [LIST_W-1:0] le_entry_list_fwd_s3;
  wire [NODE_AW-1:0] le_next_fwd_s4;
  wire [NODE_AW-1:0] le_prev_fwd_s4;
  wire [INFO_W-1:0] le_info_fwd_s4;
  wire [2:0] le_sbe_fwd_s4;
  wire [2:0] le_dbe_fwd_s4;
  wire [2:0] le_hit_fwd_s4;
  wire [LIST_W-1:0] le_entry_list_fwd_s4;

  mg_list_node_correct #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_node_correct (
      .le_code_s2(le_code_s2),
      .le_node_s2(le_node_s2),
      .le_list_s2(le_list_s2),
      .ns_next_code(ns_next_code),
      .ns_prev_code(ns_prev_code),
      .ns_info_code(ns_info_code),
      .le_code_s3(le_code_s3),
      .le_node_s3(le_node_s3),
      .le_next_s3(le_next_s3),
      .le_prev_s3(le_prev_s3),
      .le_info_s3(le_info_s3),
      .le_word_sbe_s3(le_word_sbe_s3),
      .le_word_dbe_s3(le_word_dbe_s3),
      .le_entry_list_s3(le_entry_list_s3),
      .le_code_s4(le_code_s4),
      .le_node_s4(le_node_s4),
      .le_next_s4(le_next_s4),
      .le_prev_s4(le_prev_s4),
      .le_info_s4(le_info_s4),
      .le_word_sbe_s4(le_word_sbe_s4),
      .le_word_dbe_s4(le_word_dbe_s4),
      .le_entry_list_s4(le_entry_list_s4),
      .le_next_we_s6(le_next_we_s6),
      .le_next_addr_s6(le_next_addr_s6),
      .le_next_data_s6(le_next_data_s6),
      .le_prev_we_s6(le_prev_we_s6),
      .le_prev_addr_s6(le_prev_addr_s6),
      .le_prev_data_s6(le_prev_data_s6),
      .le_info_we_s6(le_info_we_s6),
      .le_info_addr_s6(le_info_addr_s6),
      .le_info_data_s6(le_info_data_s6),
      .le_next_we_s7(le_next_we_s7),
      .le_next_addr_s7(le_next_addr_s7),
      .le_next_data_s7(le_next_data_s7),
      .le_prev_we_s7(le_prev_we_s7),
      .le_prev_addr_s7(le_prev_addr_s7),
      .le_prev_data_s7(le_prev_data_s7),
      .le_info_we_s7(le_info_we_s7),
      .le_info_addr_s7(le_info_addr_s7),
      .le_info_data_s7(le_info_data_s7),
      .le_next_fwd_s2(le_next_fwd_s2),
      .le_prev_fwd_s2(le_prev_fwd_s2),
      .le_info_fwd_s2(le_info_fwd_s2),
      .le_sbe_fwd_s2(le_sbe_fwd_s2),
      .le_dbe_fwd_s2(le_dbe_fwd_s2),
      .le_move_list_s2(le_move_list_s2),
      .le_entry_list_s2(le_entry_list_s2),
      .le_next_fwd_s3(le_next_fwd_s3),
      .le_prev_fwd_s3(le_prev_fwd_s3),
      .le_info_fwd_s3(le_info_fwd_s3),
      .le_sbe_fwd_s3(le_sbe_fwd_s3),
      .le_dbe_fwd_s3(le_dbe_fwd_s3),
      .le_hit_fwd_s3(le_hit_fwd_s3),
      .le_entry_list_fwd_s3(le_entry_list_fwd_s3),
      .le_next_fwd_s4(le_next_fwd_s4),
      .le_prev_fwd_s4(le_prev_fwd_s4),
      .le_info_fwd_s4(le_info_fwd_s4),
      .le_sbe_fwd_s4(le_sbe_fwd_s4),
      .le_dbe_fwd_s4(le_dbe_fwd_s4),
      .le_hit_fwd_s4(le_hit_fwd_s4),
      .le_entry_list_fwd_s4(le_entry_list_fwd_s4)
  );

  assign le_move_valid_s2 = le_valid_s2 & (le_code_s2 == LOP_MOVE);

  // S3 slot read

  assign le_st_rd_en = le_valid_s3 & ((le_code_s3 == LOP_LINK) | (le_code_s3 == LOP_UNLINK) |
    (le_code_s3 == LOP_MOVE) | (le_code_s3 == LOP_TICK) | (le_code_s3 == LOP_CLOSE) |
    (le_code_s3 == LOP_PUSH) | (le_code_s3 == LOP_CHECKOUT) | (le_code_s3 == LOP_SCRUB));
  assign le_st_rd_list = le_entry_list_s3;

  // S4 slot correct and S5 final values

  wire [ENTRY_W-1:0] le_entry_fwd_s4;
  wire le_entry_sbe_fwd_s4;
  wire le_entry_dbe_fwd_s4;
  wire [ENTRY_W-1:0] le_source_fwd_s4;
  wire [NODE_AW-1:0] le_next_fwd_s5;
  wire [NODE_AW-1:0] le_prev_fwd_s5;
  wire [INFO_W-1:0] le_info_fwd_s5;
  wire [2:0] le_sbe_fwd_s5;
  wire [2:0] le_dbe_fwd_s5;
  wire [LIST_W-1:0] le_entry_list_fwd_s5;
  wire le_late_info_fwd_s5;
  wire [ENTRY_W-1:0] le_entry_fwd_s5;
  wire le_entry_sbe_fwd_s5;
  wire le_entry_dbe_fwd_s5;
  wire [ENTRY_W-1:0] le_source_fwd_s5;
  wire le_clear_held_s5;
  wire le_clear_reg_s5;

  mg_list_entry_correct #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_entry_correct (
      .le_entry_list_fwd_s4(le_entry_list_fwd_s4),
      .le_src_s4(le_src_s4),
      .le_list_s4(le_list_s4),
      .st_entry(st_entry),
      .st_sbe(st_sbe),
      .st_dbe(st_dbe),
      .st_co_valid(st_co_valid),
      .st_co_list(st_co_list),
      .st_co_entry(st_co_entry),
      .le_code_s5(le_code_s5),
      .le_node_s5(le_node_s5),
      .le_list_s5(le_list_s5),
      .le_next_s5(le_next_s5),
      .le_prev_s5(le_prev_s5),
      .le_info_s5(le_info_s5),
      .le_word_sbe_s5(le_word_sbe_s5),
      .le_word_dbe_s5(le_word_dbe_s5),
      .le_entry_list_s5(le_entry_list_s5),
      .le_late_info_s5(le_late_info_s5),
      .le_entry_s5(le_entry_s5),
      .le_entry_sbe_s5(le_entry_sbe_s5),
      .le_entry_dbe_s5(le_entry_dbe_s5),
      .le_source_entry_s5(le_source_entry_s5),
      .le_next_we_s6(le_next_we_s6),
      .le_next_addr_s6(le_next_addr_s6),
      .le_next_data_s6(le_next_data_s6),
      .le_prev_we_s6(le_prev_we_s6),
      .le_prev_addr_s6(le_prev_addr_s6),
      .le_prev_data_s6(le_prev_data_s6),
      .le_info_we_s6(le_info_we_s6),
      .le_info_addr_s6(le_info_addr_s6),
      .le_info_data_s6(le_info_data_s6),
      .le_st_en_s6(le_st_en_s6),
      .le_st_list_s6(le_st_list_s6),
      .le_st_entry_s6(le_st_entry_s6),
      .le_st_kind_s6(le_st_kind_s6),
      .le_st_reg_s6(le_st_reg_s6),
      .le_co_we_s6(le_co_we_s6),
      .le_co_list_s6(le_co_list_s6),
      .le_co_entry_s6(le_co_entry_s6),
      .le_st_en_s7(le_st_en_s7),
      .le_st_list_s7(le_st_list_s7),
      .le_st_entry_s7(le_st_entry_s7),
      .le_co_we_s7(le_co_we_s7),
      .le_co_list_s7(le_co_list_s7),
      .le_co_entry_s7(le_co_entry_s7),
      .le_entry_fwd_s4(le_entry_fwd_s4),
      .le_entry_sbe_fwd_s4(le_entry_sbe_fwd_s4),
      .le_entry_dbe_fwd_s4(le_entry_dbe_fwd_s4),
      .le_source_fwd_s4(le_source_fwd_s4),
      .le_next_fwd_s5(le_next_fwd_s5),
      .le_prev_fwd_s5(le_prev_fwd_s5),
      .le_info_fwd_s5(le_info_fwd_s5),
      .le_sbe_fwd_s5(le_sbe_fwd_s5),
      .le_dbe_fwd_s5(le_dbe_fwd_s5),
      .le_entry_list_fwd_s5(le_entry_list_fwd_s5),
      .le_late_info_fwd_s5(le_late_info_fwd_s5),
      .le_entry_fwd_s5(le_entry_fwd_s5),
      .le_entry_sbe_fwd_s5(le_entry_sbe_fwd_s5),
      .le_entry_dbe_fwd_s5(le_entry_dbe_fwd_s5),
      .le_source_fwd_s5(le_source_fwd_s5),
      .le_clear_held_s5(le_clear_held_s5),
      .le_clear_reg_s5(le_clear_reg_s5)
  );

  // S5 execute

  wire le_next_we_s5;
  wire [NODE_AW-1:0] le_next_addr_s5;
  wire [NODE_AW-1:0] le_next_data_s5;
  wire le_prev_we_s5;
  wire [NODE_AW-1:0] le_prev_addr_s5;
  wire [NODE_AW-1:0] le_prev_data_s5;
  wire le_info_we_s5;
  wire [NODE_AW-1:0] le_info_addr_s5;
  wire [INFO_W-1:0] le_info_data_s5;
  wire le_st_en_s5;
  wire [LIST_W-1:0] le_st_list_s5;
  wire [ENTRY_W-1:0] le_st_entry_s5;
  wire [1:0] le_st_kind_s5;
  wire le_st_reg_s5;
  wire le_co_we_s5;
  wire le_co_reg_s5;
  wire [LIST_W-1:0] le_co_list_s5;
  wire [ENTRY_W-1:0] le_co_entry_s5;
  wire [RES_W-1:0] le_status_s5;
  wire le_due_push_s5;
  wire le_kill_valid_s5;
  wire le_corrected_s5;
  wire le_uncorrectable_s5;

  mg_list_execute #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_execute (
      .le_valid_s5(le_valid_s5),
      .le_src_s5(le_src_s5),
      .le_code_s5(le_code_s5),
      .le_node_s5(le_node_s5),
      .le_gen_s5(le_gen_s5),
      .le_list_s5(le_list_s5),
      .le_class_s5(le_class_s5),
      .le_key_s5(le_key_s5),
      .le_pair_s5(le_pair_s5),
      .le_amend_s5(le_amend_s5),
      .le_pair_ok(le_pair_ok),
      .le_next_s5(le_next_fwd_s5),
      .le_prev_s5(le_prev_fwd_s5),
      .le_info_s5(le_info_fwd_s5),
      .le_word_sbe_s5(le_sbe_fwd_s5),
      .le_word_dbe_s5(le_dbe_fwd_s5),
      .le_late_info_s5(le_late_info_fwd_s5),
      .le_entry_list_s5(le_entry_list_fwd_s5),
      .le_entry_s5(le_entry_fwd_s5),
      .le_entry_sbe_s5(le_entry_sbe_fwd_s5),
      .le_entry_dbe_s5(le_entry_dbe_fwd_s5),
      .le_source_entry_s5(le_source_fwd_s5),
      .le_clear_held_s5(le_clear_held_s5),
      .le_clear_reg_s5(le_clear_reg_s5),
      .em_q_live(em_q_live),
      .au_scrub_live(au_scrub_live),
      .au_walk_prev(au_walk_prev),
      .au_walk_prev_valid(au_walk_prev_valid),
      .au_walk_mark(au_walk_mark),
      .au_walk_first(au_walk_first),
      .au_walk_first_valid(au_walk_first_valid),
      .au_walk_expect(au_walk_expect),
      .le_next_we_s5(le_next_we_s5),
      .le_next_addr_s5(le_next_addr_s5),
      .le_next_data_s5(le_next_data_s5),
      .le_prev_we_s5(le_prev_we_s5),
      .le_prev_addr_s5(le_prev_addr_s5),
      .le_prev_data_s5(le_prev_data_s5),
      .le_info_we_s5(le_info_we_s5),
      .le_info_addr_s5(le_info_addr_s5),
      .le_info_data_s5(le_info_data_s5),
      .le_st_en_s5(le_st_en_s5),
      .le_st_list_s5(le_st_list_s5),
      .le_st_entry_s5(le_st_entry_s5),
      .le_st_kind_s5(le_st_kind_s5),
      .le_st_reg_s5(le_st_reg_s5),
      .le_co_we_s5(le_co_we_s5),
      .le_co_reg_s5(le_co_reg_s5),
      .le_co_list_s5(le_co_list_s5),
      .le_co_entry_s5(le_co_entry_s5),
      .le_status_s5(le_status_s5),
      .le_res_list_s5(le_res_list),
      .le_res_head_s5(le_res_head),
      .le_res_count_s5(le_res_count),
      .le_res_gen_s5(le_res_gen),
      .le_res_class_s5(le_res_class),
      .le_res_key_s5(le_res_key),
      .le_res_last_s5(le_res_last),
      .le_res_mark_s5(le_res_mark),
      .le_walk_append_s5(le_walk_append),
      .le_walk_unlink_s5(le_walk_unlink),
      .le_walk_checkout_s5(le_walk_checkout),
      .le_walk_mark_s5(le_walk_mark),
      .le_walk_head_s5(le_walk_head),
      .le_walk_tail_s5(le_walk_tail),
      .le_due_push_s5(le_due_push_s5),
      .le_kill_valid_s5(le_kill_valid_s5),
      .le_corrected_s5(le_corrected_s5),
      .le_uncorrectable_s5(le_uncorrectable_s5)
  );

  // Result bus and side effects
  assign le_res_valid = le_valid_s5;
  assign le_res_src = le_src_s5;
  assign le_res_code = le_code_s5;
  assign le_res_status = le_status_s5;
  assign le_res_node = le_node_s5;
  assign le_res_em_node = le_em_node_s5;
  assign le_due_push = le_due_push_s5;
  assign le_due_list = le_list_s5;
  assign le_walk_prev = le_prev_fwd_s5;
  assign le_walk_next = le_next_fwd_s5;
  assign le_kill_valid = le_kill_valid_s5;
  assign le_kill_node = le_node_s5;
  assign le_kill_gen = le_gen_s5;
  assign le_kill_amend = le_pair_s5;
  assign le_corrected = le_valid_s5 & le_corrected_s5;
  assign le_uncorrectable = le_valid_s5 & le_uncorrectable_s5;

  // The emitter lookup is driven from stage registers only, so its answer
  // can return within the cycle. It matters only for a POPPED node.
  assign le_q_valid = le_valid_s5 & (((le_code_s5 == LOP_LINK) & ~le_amend_s5) |
    ((le_code_s5 == LOP_UNLINK) & (le_src_s5 == SRC_FE)));
  assign le_q_node = le_node_s5;
  assign le_q_gen = le_gen_s5;
  assign le_q_any_gen = (le_code_s5 == LOP_LINK);

  // S6 write

  mg_list_write_record #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_write_record (
      .clk(clk),
      .rst_n(rst_n),
      .le_next_we_s5(le_next_we_s5),
      .le_next_addr_s5(le_next_addr_s5),
      .le_next_data_s5(le_next_data_s5),
      .le_prev_we_s5(le_prev_we_s5),
      .le_prev_addr_s5(le_prev_addr_s5),
      .le_prev_data_s5(le_prev_data_s5),
      .le_info_we_s5(le_info_we_s5),
      .le_info_addr_s5(le_info_addr_s5),
      .le_info_data_s5(le_info_data_s5),
      .le_st_en_s5(le_st_en_s5),
      .le_st_list_s5(le_st_list_s5),
      .le_st_entry_s5(le_st_entry_s5),
      .le_st_kind_s5(le_st_kind_s5),
      .le_st_reg_s5(le_st_reg_s5),
      .le_co_we_s5(le_co_we_s5),
      .le_co_reg_s5(le_co_reg_s5),
      .le_co_list_s5(le_co_list_s5),
      .le_co_entry_s5(le_co_entry_s5),
      .le_next_we_s6(le_next_we_s6),
      .le_next_addr_s6(le_next_addr_s6),
      .le_next_data_s6(le_next_data_s6),
      .le_prev_we_s6(le_prev_we_s6),
      .le_prev_addr_s6(le_prev_addr_s6),
      .le_prev_data_s6(le_prev_data_s6),
      .le_info_we_s6(le_info_we_s6),
      .le_info_addr_s6(le_info_addr_s6),
      .le_info_data_s6(le_info_data_s6),
      .le_st_en_s6(le_st_en_s6),
      .le_st_list_s6(le_st_list_s6),
      .le_st_entry_s6(le_st_entry_s6),
      .le_st_kind_s6(le_st_kind_s6),
      .le_st_reg_s6(le_st_reg_s6),
      .le_co_we_s6(le_co_we_s6),
      .le_co_reg_s6(le_co_reg_s6),
      .le_co_list_s6(le_co_list_s6),
      .le_co_entry_s6(le_co_entry_s6),
      .le_next_we_s7(le_next_we_s7),
      .le_next_addr_s7(le_next_addr_s7),
      .le_next_data_s7(le_next_data_s7),
      .le_prev_we_s7(le_prev_we_s7),
      .le_prev_addr_s7(le_prev_addr_s7),
      .le_prev_data_s7(le_prev_data_s7),
      .le_info_we_s7(le_info_we_s7),
      .le_info_addr_s7(le_info_addr_s7),
      .le_info_data_s7(le_info_data_s7),
      .le_st_en_s7(le_st_en_s7),
      .le_st_list_s7(le_st_list_s7),
      .le_st_entry_s7(le_st_entry_s7),
      .le_co_we_s7(le_co_we_s7),
      .le_co_list_s7(le_co_list_s7),
      .le_co_entry_s7(le_co_entry_s7)
  );

  assign le_ns_next_we = le_next_we_s6;
  assign le_ns_next_addr = le_next_addr_s6;
  assign le_ns_next_data = le_next_data_s6;
  assign le_ns_prev_we = le_prev_we_s6;
  assign le_ns_prev_addr = le_prev_addr_s6;
  assign le_ns_prev_data = le_prev_data_s6;
  assign le_ns_info_we = le_info_we_s6;
  assign le_ns_info_addr = le_info_addr_s6;
  assign le_ns_info_data = le_info_data_s6;
  assign le_st_wr_en = le_st_en_s6;
  assign le_st_wr_list = le_st_list_s6;
  assign le_st_wr_entry = le_st_entry_s6;
  assign le_st_wr_kind = le_st_kind_s6;
  assign le_st_wr_reg = le_st_reg_s6;
  assign le_st_co_we = le_co_we_s6;
  assign le_st_co_reg = le_co_reg_s6;
  assign le_st_co_entry = le_co_entry_s6;

  assign le_idle = ~(le_valid_s1 | le_valid_s2 | le_valid_s3 | le_valid_s4 | le_valid_s5 | le_valid_s6);

  // Pipeline control

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      le_valid_s1 <= 1'b0;
      le_valid_s2 <= 1'b0;
      le_valid_s3 <= 1'b0;
      le_valid_s4 <= 1'b0;
      le_valid_s5 <= 1'b0;
      le_valid_s6 <= 1'b0;
      le_pair_ok  <= 1'b0;
    end else begin
      le_valid_s1 <= le_valid_s0;
      le_valid_s2 <= le_valid_s1;
      le_valid_s3 <= le_valid_s2;
      le_valid_s4 <= le_valid_s3;
      le_valid_s5 <= le_valid_s4;
      le_valid_s6 <= le_valid_s5;

      // Outcome of the UNLINK half of an amend, for its LINK half
      if (le_valid_s5 && (le_code_s5 == LOP_UNLINK) && le_pair_s5) begin
        le_pair_ok <= (le_status_s5 == RES_OK);
      end
    end
  end

  // The emitter's copy of le_node_s5, which it writes into the prefetch
  // queue. It loads only for an emitter operation, the only result the
  // emitter reads it with, and that enable also keeps synthesis from merging
  // it back into le_node_s5.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      le_em_node_s5 <= {NODE_AW{1'b0}};
    end else if (le_valid_s4 && (le_src_s4 == SRC_EM)) begin
      le_em_node_s5 <= le_node_s4;
    end
  end

  // The emitter's copy of the S4 node and stored generation, for its gone
  // compare a cycle ahead of the result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      le_em_order_s4 <= {(GEN_W + NODE_AW) {1'b0}};
    end else if (le_valid_s3) begin
      le_em_order_s4 <= {le_info_fwd_s3[INFO_GEN_LSB+:GEN_W], le_node_s3};
    end
  end

  // Stage data

  mg_list_stage_regs #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_stage_regs (
      .clk(clk),
      .rst_n(rst_n),
      .le_src_s0(le_src_s0),
      .le_code_s0(le_code_s0),
      .le_node_s0(le_node_s0),
      .le_gen_s0(le_gen_s0),
      .le_list_s0(le_list_s0),
      .le_class_s0(le_class_s0),
      .le_key_s0(le_key_s0),
      .le_pair_s0(le_pair_s0),
      .le_amend_s0(le_amend_s0),
      .le_next_fwd_s2(le_next_fwd_s2),
      .le_prev_fwd_s2(le_prev_fwd_s2),
      .le_info_fwd_s2(le_info_fwd_s2),
      .le_sbe_fwd_s2(le_sbe_fwd_s2),
      .le_dbe_fwd_s2(le_dbe_fwd_s2),
      .le_entry_list_s2(le_entry_list_s2),
      .le_next_fwd_s3(le_next_fwd_s3),
      .le_prev_fwd_s3(le_prev_fwd_s3),
      .le_info_fwd_s3(le_info_fwd_s3),
      .le_sbe_fwd_s3(le_sbe_fwd_s3),
      .le_dbe_fwd_s3(le_dbe_fwd_s3),
      .le_entry_list_fwd_s3(le_entry_list_fwd_s3),
      .le_hit_fwd_s3(le_hit_fwd_s3),
      .le_next_fwd_s4(le_next_fwd_s4),
      .le_prev_fwd_s4(le_prev_fwd_s4),
      .le_info_fwd_s4(le_info_fwd_s4),
      .le_sbe_fwd_s4(le_sbe_fwd_s4),
      .le_dbe_fwd_s4(le_dbe_fwd_s4),
      .le_entry_list_fwd_s4(le_entry_list_fwd_s4),
      .le_hit_fwd_s4(le_hit_fwd_s4),
      .le_entry_fwd_s4(le_entry_fwd_s4),
      .le_entry_sbe_fwd_s4(le_entry_sbe_fwd_s4),
      .le_entry_dbe_fwd_s4(le_entry_dbe_fwd_s4),
      .le_source_fwd_s4(le_source_fwd_s4),
      .le_code_s1(le_code_s1),
      .le_node_s1(le_node_s1),
      .le_src_s2(le_src_s2),
      .le_code_s2(le_code_s2),
      .le_node_s2(le_node_s2),
      .le_list_s2(le_list_s2),
      .le_code_s3(le_code_s3),
      .le_node_s3(le_node_s3),
      .le_next_s3(le_next_s3),
      .le_prev_s3(le_prev_s3),
      .le_info_s3(le_info_s3),
      .le_word_sbe_s3(le_word_sbe_s3),
      .le_word_dbe_s3(le_word_dbe_s3),
      .le_entry_list_s3(le_entry_list_s3),
      .le_src_s4(le_src_s4),
      .le_code_s4(le_code_s4),
      .le_node_s4(le_node_s4),
      .le_list_s4(le_list_s4),
      .le_next_s4(le_next_s4),
      .le_prev_s4(le_prev_s4),
      .le_info_s4(le_info_s4),
      .le_word_sbe_s4(le_word_sbe_s4),
      .le_word_dbe_s4(le_word_dbe_s4),
      .le_entry_list_s4(le_entry_list_s4),
      .le_src_s5(le_src_s5),
      .le_code_s5(le_code_s5),
      .le_node_s5(le_node_s5),
      .le_gen_s5(le_gen_s5),
      .le_list_s5(le_list_s5),
      .le_class_s5(le_class_s5),
      .le_key_s5(le_key_s5),
      .le_pair_s5(le_pair_s5),
      .le_amend_s5(le_amend_s5),
      .le_next_s5(le_next_s5),
      .le_prev_s5(le_prev_s5),
      .le_info_s5(le_info_s5),
      .le_word_sbe_s5(le_word_sbe_s5),
      .le_word_dbe_s5(le_word_dbe_s5),
      .le_entry_list_s5(le_entry_list_s5),
      .le_late_info_s5(le_late_info_s5),
      .le_entry_s5(le_entry_s5),
      .le_entry_sbe_s5(le_entry_sbe_s5),
      .le_entry_dbe_s5(le_entry_dbe_s5),
      .le_source_entry_s5(le_source_entry_s5)
  );

endmodule
