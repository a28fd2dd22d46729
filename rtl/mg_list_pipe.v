// List pipeline, P0 issue to P6 write.
// The granted operation reads its node words at P1 and its list entry at P3,
// and every read is corrected with the writes of all older operations still
// in flight, including a write that lands at the edge of the read. Node words
// are forwarded at P2 to P5, entries at P4 and P5, and P5 executes on final
// values. Nothing stalls, so every stage advances every cycle. This module
// keeps the issue mux and the stage registers, and the correction stages,
// execute and the write record are modules of their own.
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
    le_iss_valid,
    le_iss_src,
    le_iss_code,
    le_iss_list,
    le_iss_key,
    le_iss_class,
    le_move_valid_p2,
    le_move_list_p2,
    le_res_valid,
    le_res_src,
    le_res_code,
    le_res_status,
    le_res_node,
    le_res_gen,
    le_res_class,
    le_res_key,
    le_res_list,
    le_res_head,
    le_res_count,
    le_res_last,
    le_res_mark,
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
    ns_raw_next,
    ns_next,
    ns_prev,
    ns_info,
    ns_sbe,
    ns_dbe,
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

  // issue bus
  output le_iss_valid;
  output [SRC_W-1:0] le_iss_src;
  output [LOP_W-1:0] le_iss_code;
  output [LIST_W-1:0] le_iss_list;
  output [KEY_W-1:0] le_iss_key;
  output [CLASS_W-1:0] le_iss_class;

  // MOVE destination for the scoreboard
  output le_move_valid_p2;
  output [LIST_W-1:0] le_move_list_p2;

  // result bus
  output le_res_valid;
  output [SRC_W-1:0] le_res_src;
  output [LOP_W-1:0] le_res_code;
  output [RES_W-1:0] le_res_status;
  output [NODE_AW-1:0] le_res_node;
  output [GEN_W-1:0] le_res_gen;
  output [CLASS_W-1:0] le_res_class;
  output [KEY_W-1:0] le_res_key;
  output [LIST_W-1:0] le_res_list;
  output [NODE_AW-1:0] le_res_head;
  output [COUNT_W-1:0] le_res_count;
  output le_res_last;
  output le_res_mark;

  // walk notices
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
  input [NODE_AW-1:0] ns_raw_next;
  input [NODE_AW-1:0] ns_next;
  input [NODE_AW-1:0] ns_prev;
  input [INFO_W-1:0] ns_info;
  input [2:0] ns_sbe;
  input [2:0] ns_dbe;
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

  reg valid_p1;
  reg [SRC_W-1:0] src_p1;
  reg [LOP_W-1:0] code_p1;
  reg [NODE_AW-1:0] node_p1;
  reg [GEN_W-1:0] gen_p1;
  reg [LIST_W-1:0] list_p1;
  reg [CLASS_W-1:0] class_p1;
  reg [KEY_W-1:0] key_p1;
  reg pair_p1;
  reg amend_p1;

  reg valid_p2;
  reg [SRC_W-1:0] src_p2;
  reg [LOP_W-1:0] code_p2;
  reg [NODE_AW-1:0] node_p2;
  reg [GEN_W-1:0] gen_p2;
  reg [LIST_W-1:0] list_p2;
  reg [CLASS_W-1:0] class_p2;
  reg [KEY_W-1:0] key_p2;
  reg pair_p2;
  reg amend_p2;

  reg valid_p3;
  reg [SRC_W-1:0] src_p3;
  reg [LOP_W-1:0] code_p3;
  reg [NODE_AW-1:0] node_p3;
  reg [GEN_W-1:0] gen_p3;
  reg [LIST_W-1:0] list_p3;
  reg [CLASS_W-1:0] class_p3;
  reg [KEY_W-1:0] key_p3;
  reg pair_p3;
  reg amend_p3;
  reg [NODE_AW-1:0] next_p3;
  reg [NODE_AW-1:0] prev_p3;
  reg [INFO_W-1:0] info_p3;
  reg [2:0] word_sbe_p3;
  reg [2:0] word_dbe_p3;
  reg [LIST_W-1:0] entry_list_p3;

  reg valid_p4;
  reg [SRC_W-1:0] src_p4;
  reg [LOP_W-1:0] code_p4;
  reg [NODE_AW-1:0] node_p4;
  reg [GEN_W-1:0] gen_p4;
  reg [LIST_W-1:0] list_p4;
  reg [CLASS_W-1:0] class_p4;
  reg [KEY_W-1:0] key_p4;
  reg pair_p4;
  reg amend_p4;
  reg [NODE_AW-1:0] next_p4;
  reg [NODE_AW-1:0] prev_p4;
  reg [INFO_W-1:0] info_p4;
  reg [2:0] word_sbe_p4;
  reg [2:0] word_dbe_p4;
  reg [LIST_W-1:0] entry_list_p4;
  reg late_info_p4;

  reg valid_p5;
  reg [SRC_W-1:0] src_p5;
  reg [LOP_W-1:0] code_p5;
  reg [NODE_AW-1:0] node_p5;
  reg [GEN_W-1:0] gen_p5;
  reg [LIST_W-1:0] list_p5;
  reg [CLASS_W-1:0] class_p5;
  reg [KEY_W-1:0] key_p5;
  reg pair_p5;
  reg amend_p5;
  reg [NODE_AW-1:0] next_p5;
  reg [NODE_AW-1:0] prev_p5;
  reg [INFO_W-1:0] info_p5;
  reg [2:0] word_sbe_p5;
  reg [2:0] word_dbe_p5;
  reg [LIST_W-1:0] entry_list_p5;
  reg late_info_p5;
  reg [ENTRY_W-1:0] entry_p5;
  reg entry_sbe_p5;
  reg entry_dbe_p5;
  reg [ENTRY_W-1:0] source_entry_p5;

  reg valid_p6;

  // P6 write and retired record
  wire next_we_p6;
  wire [NODE_AW-1:0] next_addr_p6;
  wire [NODE_AW-1:0] next_data_p6;
  wire prev_we_p6;
  wire [NODE_AW-1:0] prev_addr_p6;
  wire [NODE_AW-1:0] prev_data_p6;
  wire info_we_p6;
  wire [NODE_AW-1:0] info_addr_p6;
  wire [INFO_W-1:0] info_data_p6;
  wire st_en_p6;
  wire [LIST_W-1:0] st_list_p6;
  wire [ENTRY_W-1:0] st_entry_p6;
  wire [1:0] st_kind_p6;
  wire st_reg_p6;
  wire co_we_p6;
  wire co_reg_p6;
  wire [LIST_W-1:0] co_list_p6;
  wire [ENTRY_W-1:0] co_entry_p6;
  wire next_we_p7;
  wire [NODE_AW-1:0] next_addr_p7;
  wire [NODE_AW-1:0] next_data_p7;
  wire prev_we_p7;
  wire [NODE_AW-1:0] prev_addr_p7;
  wire [NODE_AW-1:0] prev_data_p7;
  wire info_we_p7;
  wire [NODE_AW-1:0] info_addr_p7;
  wire [INFO_W-1:0] info_data_p7;
  wire st_en_p7;
  wire [LIST_W-1:0] st_list_p7;
  wire [ENTRY_W-1:0] st_entry_p7;
  wire co_we_p7;
  wire [LIST_W-1:0] co_list_p7;
  wire [ENTRY_W-1:0] co_entry_p7;

  reg pair_ok;

  // P0 issue

  wire valid_p0;
  wire [SRC_W-1:0] src_p0;
  wire [LOP_W-1:0] code_p0;
  wire [NODE_AW-1:0] node_p0;
  wire [GEN_W-1:0] gen_p0;
  wire [LIST_W-1:0] list_p0;
  wire [CLASS_W-1:0] class_p0;
  wire [KEY_W-1:0] key_p0;
  wire pair_p0;
  wire amend_p0;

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
      .valid_p2(valid_p2),
      .src_p2(src_p2),
      .code_p2(code_p2),
      .ns_raw_next(ns_raw_next),
      .valid_p0(valid_p0),
      .src_p0(src_p0),
      .code_p0(code_p0),
      .node_p0(node_p0),
      .gen_p0(gen_p0),
      .list_p0(list_p0),
      .class_p0(class_p0),
      .key_p0(key_p0),
      .pair_p0(pair_p0),
      .amend_p0(amend_p0)
  );

  assign le_iss_valid = valid_p0;
  assign le_iss_src = src_p0;
  assign le_iss_code = code_p0;
  assign le_iss_list = list_p0;
  assign le_iss_key = key_p0;
  assign le_iss_class = class_p0;

  // P1 node read

  assign le_ns_rd_en = valid_p1 & ((code_p1 == LOP_LINK) | (code_p1 == LOP_UNLINK) |
    (code_p1 == LOP_POP) | (code_p1 == LOP_MOVE) | (code_p1 == LOP_SCRUB));
  assign le_ns_rd_node = node_p1;

  // P2 to P4 node correct

  wire [NODE_AW-1:0] next_fwd_p2;
  wire [NODE_AW-1:0] prev_fwd_p2;
  wire [INFO_W-1:0] info_fwd_p2;
  wire [2:0] sbe_fwd_p2;
  wire [2:0] dbe_fwd_p2;
  wire [LIST_W-1:0] move_list_p2;
  wire [LIST_W-1:0] entry_list_p2;
  wire [NODE_AW-1:0] next_fwd_p3;
  wire [NODE_AW-1:0] prev_fwd_p3;
  wire [INFO_W-1:0] info_fwd_p3;
  wire [2:0] sbe_fwd_p3;
  wire [2:0] dbe_fwd_p3;
  wire [2:0] hit_fwd_p3;
  wire [LIST_W-1:0] entry_list_fwd_p3;
  wire [NODE_AW-1:0] next_fwd_p4;
  wire [NODE_AW-1:0] prev_fwd_p4;
  wire [INFO_W-1:0] info_fwd_p4;
  wire [2:0] sbe_fwd_p4;
  wire [2:0] dbe_fwd_p4;
  wire [2:0] hit_fwd_p4;
  wire [LIST_W-1:0] entry_list_fwd_p4;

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
      .code_p2(code_p2),
      .node_p2(node_p2),
      .list_p2(list_p2),
      .ns_next(ns_next),
      .ns_prev(ns_prev),
      .ns_info(ns_info),
      .ns_sbe(ns_sbe),
      .ns_dbe(ns_dbe),
      .code_p3(code_p3),
      .node_p3(node_p3),
      .next_p3(next_p3),
      .prev_p3(prev_p3),
      .info_p3(info_p3),
      .word_sbe_p3(word_sbe_p3),
      .word_dbe_p3(word_dbe_p3),
      .entry_list_p3(entry_list_p3),
      .code_p4(code_p4),
      .node_p4(node_p4),
      .next_p4(next_p4),
      .prev_p4(prev_p4),
      .info_p4(info_p4),
      .word_sbe_p4(word_sbe_p4),
      .word_dbe_p4(word_dbe_p4),
      .entry_list_p4(entry_list_p4),
      .next_we_p6(next_we_p6),
      .next_addr_p6(next_addr_p6),
      .next_data_p6(next_data_p6),
      .prev_we_p6(prev_we_p6),
      .prev_addr_p6(prev_addr_p6),
      .prev_data_p6(prev_data_p6),
      .info_we_p6(info_we_p6),
      .info_addr_p6(info_addr_p6),
      .info_data_p6(info_data_p6),
      .next_we_p7(next_we_p7),
      .next_addr_p7(next_addr_p7),
      .next_data_p7(next_data_p7),
      .prev_we_p7(prev_we_p7),
      .prev_addr_p7(prev_addr_p7),
      .prev_data_p7(prev_data_p7),
      .info_we_p7(info_we_p7),
      .info_addr_p7(info_addr_p7),
      .info_data_p7(info_data_p7),
      .next_fwd_p2(next_fwd_p2),
      .prev_fwd_p2(prev_fwd_p2),
      .info_fwd_p2(info_fwd_p2),
      .sbe_fwd_p2(sbe_fwd_p2),
      .dbe_fwd_p2(dbe_fwd_p2),
      .move_list_p2(move_list_p2),
      .entry_list_p2(entry_list_p2),
      .next_fwd_p3(next_fwd_p3),
      .prev_fwd_p3(prev_fwd_p3),
      .info_fwd_p3(info_fwd_p3),
      .sbe_fwd_p3(sbe_fwd_p3),
      .dbe_fwd_p3(dbe_fwd_p3),
      .hit_fwd_p3(hit_fwd_p3),
      .entry_list_fwd_p3(entry_list_fwd_p3),
      .next_fwd_p4(next_fwd_p4),
      .prev_fwd_p4(prev_fwd_p4),
      .info_fwd_p4(info_fwd_p4),
      .sbe_fwd_p4(sbe_fwd_p4),
      .dbe_fwd_p4(dbe_fwd_p4),
      .hit_fwd_p4(hit_fwd_p4),
      .entry_list_fwd_p4(entry_list_fwd_p4)
  );

  assign le_move_valid_p2 = valid_p2 & (code_p2 == LOP_MOVE);
  assign le_move_list_p2 = move_list_p2;

  // P3 slot read

  assign le_st_rd_en = valid_p3 & ((code_p3 == LOP_LINK) | (code_p3 == LOP_UNLINK) |
    (code_p3 == LOP_MOVE) | (code_p3 == LOP_TICK) | (code_p3 == LOP_CLOSE) |
    (code_p3 == LOP_PUSH) | (code_p3 == LOP_CHECKOUT) | (code_p3 == LOP_SCRUB));
  assign le_st_rd_list = entry_list_p3;

  // P4 slot correct and P5 final values

  wire [ENTRY_W-1:0] entry_fwd_p4;
  wire entry_sbe_fwd_p4;
  wire entry_dbe_fwd_p4;
  wire [ENTRY_W-1:0] source_fwd_p4;
  wire [NODE_AW-1:0] next_fwd_p5;
  wire [NODE_AW-1:0] prev_fwd_p5;
  wire [INFO_W-1:0] info_fwd_p5;
  wire [2:0] sbe_fwd_p5;
  wire [2:0] dbe_fwd_p5;
  wire [LIST_W-1:0] entry_list_fwd_p5;
  wire late_info_fwd_p5;
  wire [ENTRY_W-1:0] entry_fwd_p5;
  wire entry_sbe_fwd_p5;
  wire entry_dbe_fwd_p5;
  wire [ENTRY_W-1:0] source_fwd_p5;
  wire clear_held_p5;
  wire clear_reg_p5;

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
      .entry_list_fwd_p4(entry_list_fwd_p4),
      .src_p4(src_p4),
      .list_p4(list_p4),
      .st_entry(st_entry),
      .st_sbe(st_sbe),
      .st_dbe(st_dbe),
      .st_co_valid(st_co_valid),
      .st_co_list(st_co_list),
      .st_co_entry(st_co_entry),
      .code_p5(code_p5),
      .node_p5(node_p5),
      .list_p5(list_p5),
      .next_p5(next_p5),
      .prev_p5(prev_p5),
      .info_p5(info_p5),
      .word_sbe_p5(word_sbe_p5),
      .word_dbe_p5(word_dbe_p5),
      .entry_list_p5(entry_list_p5),
      .late_info_p5(late_info_p5),
      .entry_p5(entry_p5),
      .entry_sbe_p5(entry_sbe_p5),
      .entry_dbe_p5(entry_dbe_p5),
      .source_entry_p5(source_entry_p5),
      .next_we_p6(next_we_p6),
      .next_addr_p6(next_addr_p6),
      .next_data_p6(next_data_p6),
      .prev_we_p6(prev_we_p6),
      .prev_addr_p6(prev_addr_p6),
      .prev_data_p6(prev_data_p6),
      .info_we_p6(info_we_p6),
      .info_addr_p6(info_addr_p6),
      .info_data_p6(info_data_p6),
      .st_en_p6(st_en_p6),
      .st_list_p6(st_list_p6),
      .st_entry_p6(st_entry_p6),
      .st_kind_p6(st_kind_p6),
      .st_reg_p6(st_reg_p6),
      .co_we_p6(co_we_p6),
      .co_list_p6(co_list_p6),
      .co_entry_p6(co_entry_p6),
      .st_en_p7(st_en_p7),
      .st_list_p7(st_list_p7),
      .st_entry_p7(st_entry_p7),
      .co_we_p7(co_we_p7),
      .co_list_p7(co_list_p7),
      .co_entry_p7(co_entry_p7),
      .entry_fwd_p4(entry_fwd_p4),
      .entry_sbe_fwd_p4(entry_sbe_fwd_p4),
      .entry_dbe_fwd_p4(entry_dbe_fwd_p4),
      .source_fwd_p4(source_fwd_p4),
      .next_fwd_p5(next_fwd_p5),
      .prev_fwd_p5(prev_fwd_p5),
      .info_fwd_p5(info_fwd_p5),
      .sbe_fwd_p5(sbe_fwd_p5),
      .dbe_fwd_p5(dbe_fwd_p5),
      .entry_list_fwd_p5(entry_list_fwd_p5),
      .late_info_fwd_p5(late_info_fwd_p5),
      .entry_fwd_p5(entry_fwd_p5),
      .entry_sbe_fwd_p5(entry_sbe_fwd_p5),
      .entry_dbe_fwd_p5(entry_dbe_fwd_p5),
      .source_fwd_p5(source_fwd_p5),
      .clear_held_p5(clear_held_p5),
      .clear_reg_p5(clear_reg_p5)
  );

  // P5 execute

  wire next_we_p5;
  wire [NODE_AW-1:0] next_addr_p5;
  wire [NODE_AW-1:0] next_data_p5;
  wire prev_we_p5;
  wire [NODE_AW-1:0] prev_addr_p5;
  wire [NODE_AW-1:0] prev_data_p5;
  wire info_we_p5;
  wire [NODE_AW-1:0] info_addr_p5;
  wire [INFO_W-1:0] info_data_p5;
  wire st_en_p5;
  wire [LIST_W-1:0] st_list_p5;
  wire [ENTRY_W-1:0] st_entry_p5;
  wire [1:0] st_kind_p5;
  wire st_reg_p5;
  wire co_we_p5;
  wire co_reg_p5;
  wire [LIST_W-1:0] co_list_p5;
  wire [ENTRY_W-1:0] co_entry_p5;
  wire [RES_W-1:0] status_p5;
  wire due_push_p5;
  wire kill_valid_p5;
  wire corrected_p5;
  wire uncorrectable_p5;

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
      .valid_p5(valid_p5),
      .src_p5(src_p5),
      .code_p5(code_p5),
      .node_p5(node_p5),
      .gen_p5(gen_p5),
      .list_p5(list_p5),
      .class_p5(class_p5),
      .key_p5(key_p5),
      .pair_p5(pair_p5),
      .amend_p5(amend_p5),
      .pair_ok(pair_ok),
      .next_p5(next_fwd_p5),
      .prev_p5(prev_fwd_p5),
      .info_p5(info_fwd_p5),
      .word_sbe_p5(sbe_fwd_p5),
      .word_dbe_p5(dbe_fwd_p5),
      .late_info_p5(late_info_fwd_p5),
      .entry_list_p5(entry_list_fwd_p5),
      .entry_p5(entry_fwd_p5),
      .entry_sbe_p5(entry_sbe_fwd_p5),
      .entry_dbe_p5(entry_dbe_fwd_p5),
      .source_entry_p5(source_fwd_p5),
      .clear_held_p5(clear_held_p5),
      .clear_reg_p5(clear_reg_p5),
      .em_q_live(em_q_live),
      .au_scrub_live(au_scrub_live),
      .au_walk_prev(au_walk_prev),
      .au_walk_prev_valid(au_walk_prev_valid),
      .au_walk_mark(au_walk_mark),
      .next_we_p5(next_we_p5),
      .next_addr_p5(next_addr_p5),
      .next_data_p5(next_data_p5),
      .prev_we_p5(prev_we_p5),
      .prev_addr_p5(prev_addr_p5),
      .prev_data_p5(prev_data_p5),
      .info_we_p5(info_we_p5),
      .info_addr_p5(info_addr_p5),
      .info_data_p5(info_data_p5),
      .st_en_p5(st_en_p5),
      .st_list_p5(st_list_p5),
      .st_entry_p5(st_entry_p5),
      .st_kind_p5(st_kind_p5),
      .st_reg_p5(st_reg_p5),
      .co_we_p5(co_we_p5),
      .co_reg_p5(co_reg_p5),
      .co_list_p5(co_list_p5),
      .co_entry_p5(co_entry_p5),
      .status_p5(status_p5),
      .res_list_p5(le_res_list),
      .res_head_p5(le_res_head),
      .res_count_p5(le_res_count),
      .res_gen_p5(le_res_gen),
      .res_class_p5(le_res_class),
      .res_key_p5(le_res_key),
      .res_last_p5(le_res_last),
      .res_mark_p5(le_res_mark),
      .walk_unlink_p5(le_walk_unlink),
      .walk_checkout_p5(le_walk_checkout),
      .walk_mark_p5(le_walk_mark),
      .walk_head_p5(le_walk_head),
      .walk_tail_p5(le_walk_tail),
      .due_push_p5(due_push_p5),
      .kill_valid_p5(kill_valid_p5),
      .corrected_p5(corrected_p5),
      .uncorrectable_p5(uncorrectable_p5)
  );

  // Result bus and side effects
  assign le_res_valid = valid_p5;
  assign le_res_src = src_p5;
  assign le_res_code = code_p5;
  assign le_res_status = status_p5;
  assign le_res_node = node_p5;
  assign le_due_push = due_push_p5;
  assign le_due_list = list_p5;
  assign le_walk_prev = prev_fwd_p5;
  assign le_walk_next = next_fwd_p5;
  assign le_kill_valid = kill_valid_p5;
  assign le_kill_node = node_p5;
  assign le_kill_gen = gen_p5;
  assign le_kill_amend = pair_p5;
  assign le_corrected = valid_p5 & corrected_p5;
  assign le_uncorrectable = valid_p5 & uncorrectable_p5;

  // The emitter lookup is driven from stage registers only, so its answer
  // can return within the cycle. It matters only for a POPPED node.
  assign le_q_valid = valid_p5 & (((code_p5 == LOP_LINK) & ~amend_p5) |
    ((code_p5 == LOP_UNLINK) & (src_p5 == SRC_FE)));
  assign le_q_node = node_p5;
  assign le_q_gen = gen_p5;
  assign le_q_any_gen = (code_p5 == LOP_LINK);

  // P6 write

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
      .next_we_p5(next_we_p5),
      .next_addr_p5(next_addr_p5),
      .next_data_p5(next_data_p5),
      .prev_we_p5(prev_we_p5),
      .prev_addr_p5(prev_addr_p5),
      .prev_data_p5(prev_data_p5),
      .info_we_p5(info_we_p5),
      .info_addr_p5(info_addr_p5),
      .info_data_p5(info_data_p5),
      .st_en_p5(st_en_p5),
      .st_list_p5(st_list_p5),
      .st_entry_p5(st_entry_p5),
      .st_kind_p5(st_kind_p5),
      .st_reg_p5(st_reg_p5),
      .co_we_p5(co_we_p5),
      .co_reg_p5(co_reg_p5),
      .co_list_p5(co_list_p5),
      .co_entry_p5(co_entry_p5),
      .next_we_p6(next_we_p6),
      .next_addr_p6(next_addr_p6),
      .next_data_p6(next_data_p6),
      .prev_we_p6(prev_we_p6),
      .prev_addr_p6(prev_addr_p6),
      .prev_data_p6(prev_data_p6),
      .info_we_p6(info_we_p6),
      .info_addr_p6(info_addr_p6),
      .info_data_p6(info_data_p6),
      .st_en_p6(st_en_p6),
      .st_list_p6(st_list_p6),
      .st_entry_p6(st_entry_p6),
      .st_kind_p6(st_kind_p6),
      .st_reg_p6(st_reg_p6),
      .co_we_p6(co_we_p6),
      .co_reg_p6(co_reg_p6),
      .co_list_p6(co_list_p6),
      .co_entry_p6(co_entry_p6),
      .next_we_p7(next_we_p7),
      .next_addr_p7(next_addr_p7),
      .next_data_p7(next_data_p7),
      .prev_we_p7(prev_we_p7),
      .prev_addr_p7(prev_addr_p7),
      .prev_data_p7(prev_data_p7),
      .info_we_p7(info_we_p7),
      .info_addr_p7(info_addr_p7),
      .info_data_p7(info_data_p7),
      .st_en_p7(st_en_p7),
      .st_list_p7(st_list_p7),
      .st_entry_p7(st_entry_p7),
      .co_we_p7(co_we_p7),
      .co_list_p7(co_list_p7),
      .co_entry_p7(co_entry_p7)
  );

  assign le_ns_next_we = next_we_p6;
  assign le_ns_next_addr = next_addr_p6;
  assign le_ns_next_data = next_data_p6;
  assign le_ns_prev_we = prev_we_p6;
  assign le_ns_prev_addr = prev_addr_p6;
  assign le_ns_prev_data = prev_data_p6;
  assign le_ns_info_we = info_we_p6;
  assign le_ns_info_addr = info_addr_p6;
  assign le_ns_info_data = info_data_p6;
  assign le_st_wr_en = st_en_p6;
  assign le_st_wr_list = st_list_p6;
  assign le_st_wr_entry = st_entry_p6;
  assign le_st_wr_kind = st_kind_p6;
  assign le_st_wr_reg = st_reg_p6;
  assign le_st_co_we = co_we_p6;
  assign le_st_co_reg = co_reg_p6;
  assign le_st_co_entry = co_entry_p6;

  assign le_idle = ~(valid_p1 | valid_p2 | valid_p3 | valid_p4 | valid_p5 | valid_p6);

  // Pipeline control

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      valid_p5 <= 1'b0;
      valid_p6 <= 1'b0;
      pair_ok  <= 1'b0;
    end else begin
      valid_p1 <= valid_p0;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
      valid_p5 <= valid_p4;
      valid_p6 <= valid_p5;

      // Outcome of the UNLINK half of an amend, for its LINK half
      if (valid_p5 && (code_p5 == LOP_UNLINK) && pair_p5) begin
        pair_ok <= (status_p5 == RES_OK);
      end
    end
  end

  // Pipeline data

  // Data registers are reset as well, so that every field is known out of
  // reset even where a valid bit already qualifies it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_p1 <= SRC_FE;
      code_p1 <= LOP_NOP;
      node_p1 <= {NODE_AW{1'b0}};
      gen_p1 <= {GEN_W{1'b0}};
      list_p1 <= {LIST_W{1'b0}};
      class_p1 <= {CLASS_W{1'b0}};
      key_p1 <= {KEY_W{1'b0}};
      pair_p1 <= 1'b0;
      amend_p1 <= 1'b0;

      src_p2 <= SRC_FE;
      code_p2 <= LOP_NOP;
      node_p2 <= {NODE_AW{1'b0}};
      gen_p2 <= {GEN_W{1'b0}};
      list_p2 <= {LIST_W{1'b0}};
      class_p2 <= {CLASS_W{1'b0}};
      key_p2 <= {KEY_W{1'b0}};
      pair_p2 <= 1'b0;
      amend_p2 <= 1'b0;

      src_p3 <= SRC_FE;
      code_p3 <= LOP_NOP;
      node_p3 <= {NODE_AW{1'b0}};
      gen_p3 <= {GEN_W{1'b0}};
      list_p3 <= {LIST_W{1'b0}};
      class_p3 <= {CLASS_W{1'b0}};
      key_p3 <= {KEY_W{1'b0}};
      pair_p3 <= 1'b0;
      amend_p3 <= 1'b0;
      next_p3 <= {NODE_AW{1'b0}};
      prev_p3 <= {NODE_AW{1'b0}};
      info_p3 <= {INFO_W{1'b0}};
      word_sbe_p3 <= 3'b000;
      word_dbe_p3 <= 3'b000;
      entry_list_p3 <= {LIST_W{1'b0}};

      src_p4 <= SRC_FE;
      code_p4 <= LOP_NOP;
      node_p4 <= {NODE_AW{1'b0}};
      gen_p4 <= {GEN_W{1'b0}};
      list_p4 <= {LIST_W{1'b0}};
      class_p4 <= {CLASS_W{1'b0}};
      key_p4 <= {KEY_W{1'b0}};
      pair_p4 <= 1'b0;
      amend_p4 <= 1'b0;
      next_p4 <= {NODE_AW{1'b0}};
      prev_p4 <= {NODE_AW{1'b0}};
      info_p4 <= {INFO_W{1'b0}};
      word_sbe_p4 <= 3'b000;
      word_dbe_p4 <= 3'b000;
      entry_list_p4 <= {LIST_W{1'b0}};
      late_info_p4 <= 1'b0;

      src_p5 <= SRC_FE;
      code_p5 <= LOP_NOP;
      node_p5 <= {NODE_AW{1'b0}};
      gen_p5 <= {GEN_W{1'b0}};
      list_p5 <= {LIST_W{1'b0}};
      class_p5 <= {CLASS_W{1'b0}};
      key_p5 <= {KEY_W{1'b0}};
      pair_p5 <= 1'b0;
      amend_p5 <= 1'b0;
      next_p5 <= {NODE_AW{1'b0}};
      prev_p5 <= {NODE_AW{1'b0}};
      info_p5 <= {INFO_W{1'b0}};
      word_sbe_p5 <= 3'b000;
      word_dbe_p5 <= 3'b000;
      entry_list_p5 <= {LIST_W{1'b0}};
      late_info_p5 <= 1'b0;
      entry_p5 <= {ENTRY_W{1'b0}};
      entry_sbe_p5 <= 1'b0;
      entry_dbe_p5 <= 1'b0;
      source_entry_p5 <= {ENTRY_W{1'b0}};


    end else begin
      // P0 to P1
      src_p1 <= src_p0;
      code_p1 <= code_p0;
      node_p1 <= node_p0;
      gen_p1 <= gen_p0;
      list_p1 <= list_p0;
      class_p1 <= class_p0;
      key_p1 <= key_p0;
      pair_p1 <= pair_p0;
      amend_p1 <= amend_p0;

      // P1 to P2
      src_p2 <= src_p1;
      code_p2 <= code_p1;
      node_p2 <= node_p1;
      gen_p2 <= gen_p1;
      list_p2 <= list_p1;
      class_p2 <= class_p1;
      key_p2 <= key_p1;
      pair_p2 <= pair_p1;
      amend_p2 <= amend_p1;

      // P2 to P3
      src_p3 <= src_p2;
      code_p3 <= code_p2;
      node_p3 <= node_p2;
      gen_p3 <= gen_p2;
      list_p3 <= list_p2;
      class_p3 <= class_p2;
      key_p3 <= key_p2;
      pair_p3 <= pair_p2;
      amend_p3 <= amend_p2;
      next_p3 <= next_fwd_p2;
      prev_p3 <= prev_fwd_p2;
      info_p3 <= info_fwd_p2;
      word_sbe_p3 <= sbe_fwd_p2;
      word_dbe_p3 <= dbe_fwd_p2;
      entry_list_p3 <= entry_list_p2;

      // P3 to P4
      src_p4 <= src_p3;
      code_p4 <= code_p3;
      node_p4 <= node_p3;
      gen_p4 <= gen_p3;
      list_p4 <= list_p3;
      class_p4 <= class_p3;
      key_p4 <= key_p3;
      pair_p4 <= pair_p3;
      amend_p4 <= amend_p3;
      next_p4 <= next_fwd_p3;
      prev_p4 <= prev_fwd_p3;
      info_p4 <= info_fwd_p3;
      word_sbe_p4 <= sbe_fwd_p3;
      word_dbe_p4 <= dbe_fwd_p3;
      entry_list_p4 <= entry_list_fwd_p3;
      late_info_p4 <= hit_fwd_p3[NS_INFO];

      // P4 to P5
      src_p5 <= src_p4;
      code_p5 <= code_p4;
      node_p5 <= node_p4;
      gen_p5 <= gen_p4;
      list_p5 <= list_p4;
      class_p5 <= class_p4;
      key_p5 <= key_p4;
      pair_p5 <= pair_p4;
      amend_p5 <= amend_p4;
      next_p5 <= next_fwd_p4;
      prev_p5 <= prev_fwd_p4;
      info_p5 <= info_fwd_p4;
      word_sbe_p5 <= sbe_fwd_p4;
      word_dbe_p5 <= dbe_fwd_p4;
      entry_list_p5 <= entry_list_fwd_p4;
      late_info_p5 <= late_info_p4 | hit_fwd_p4[NS_INFO];
      entry_p5 <= entry_fwd_p4;
      entry_sbe_p5 <= entry_sbe_fwd_p4;
      entry_dbe_p5 <= entry_dbe_fwd_p4;
      source_entry_p5 <= source_fwd_p4;
    end
  end

endmodule
