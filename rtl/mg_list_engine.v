// List engine.
// Every change to a list goes through this one in-order pipeline, one
// operation per cycle, so ordering, ownership and forwarding are settled here.
// The arbiter grants one requestor per cycle, the scoreboard tracks the lists
// that in-flight LINKs and MOVEs will touch, and the pipeline reads, forwards,
// executes and writes back.
module mg_list_engine (
    clk,
    rst_n,
    fe_op_valid,
    fe_op_code,
    fe_op_node,
    fe_op_gen,
    fe_op_list,
    fe_op_class,
    fe_op_key,
    fe_op_pair,
    fe_op_amend,
    fe_urgent,
    fe_near_full,
    le_fe_grant,
    te_op_valid,
    te_op_code,
    te_op_node,
    te_op_list,
    te_op_chain,
    te_op_first,
    te_op_chk,
    te_op_chk_lo,
    te_op_chk_hi,
    le_te_grant,
    em_op_valid,
    em_op_code,
    em_op_node,
    em_op_gen,
    em_op_list,
    em_op_chain,
    em_op_first,
    le_em_grant,
    au_op_valid,
    au_op_code,
    au_op_node,
    au_op_list,
    au_op_step,
    au_op_guard,
    le_au_grant,
    au_hold,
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

  // front end requests
  input fe_op_valid;
  input [LOP_W-1:0] fe_op_code;
  input [NODE_AW-1:0] fe_op_node;
  input [GEN_W-1:0] fe_op_gen;
  input [LIST_W-1:0] fe_op_list;
  input [CLASS_W-1:0] fe_op_class;
  input [KEY_W-1:0] fe_op_key;
  input fe_op_pair;
  input fe_op_amend;
  input fe_urgent;
  input fe_near_full;
  output le_fe_grant;

  // tick and cascade requests
  input te_op_valid;
  input [LOP_W-1:0] te_op_code;
  input [NODE_AW-1:0] te_op_node;
  input [LIST_W-1:0] te_op_list;
  input te_op_chain;
  input te_op_first;
  input te_op_chk;
  input [LIST_W-1:0] te_op_chk_lo;
  input [LIST_W-1:0] te_op_chk_hi;
  output le_te_grant;

  // emitter requests
  input em_op_valid;
  input [LOP_W-1:0] em_op_code;
  input [NODE_AW-1:0] em_op_node;
  input [GEN_W-1:0] em_op_gen;
  input [LIST_W-1:0] em_op_list;
  input em_op_chain;
  input em_op_first;
  output le_em_grant;

  // audit requests
  input au_op_valid;
  input [LOP_W-1:0] au_op_code;
  input [NODE_AW-1:0] au_op_node;
  input [LIST_W-1:0] au_op_list;
  input [CLASS_W-1:0] au_op_step;
  input au_op_guard;
  output le_au_grant;
  input au_hold;

  // scrubber walk state
  input au_scrub_live;
  input [NODE_AW-1:0] au_walk_prev;
  input au_walk_prev_valid;
  input au_walk_mark;
  input [NODE_AW-1:0] au_walk_first;
  input au_walk_first_valid;
  input [COUNT_W-1:0] au_walk_expect;

  // issue bus at S0
  output le_iss_valid;
  output [SRC_W-1:0] le_iss_src;
  output [LOP_W-1:0] le_iss_code;
  output [LIST_W-1:0] le_iss_list;
  output [KEY_W-1:0] le_iss_key;
  output [CLASS_W-1:0] le_iss_class;

  // result bus at S5
  output le_res_valid;
  output [SRC_W-1:0] le_res_src;
  output [LOP_W-1:0] le_res_code;
  output [RES_W-1:0] le_res_status;
  output [NODE_AW-1:0] le_res_node;
  output [NODE_AW-1:0] le_res_em_node;  // le_res_node for the emitter's comparators
  output [GEN_W+NODE_AW-1:0] le_em_order_s4;  // S4 node and generation for the emitter
  output [GEN_W-1:0] le_res_gen;
  output [CLASS_W-1:0] le_res_class;
  output [KEY_W-1:0] le_res_key;
  output [LIST_W-1:0] le_res_list;
  output [NODE_AW-1:0] le_res_head;
  output [COUNT_W-1:0] le_res_count;
  output le_res_last;
  output le_res_mark;

  // walk notices at S5
  output le_walk_append;
  output le_walk_unlink;
  output le_walk_checkout;
  output le_walk_mark;
  output [NODE_AW-1:0] le_walk_prev;
  output [NODE_AW-1:0] le_walk_next;
  output le_walk_head;
  output le_walk_tail;

  // due queue push at S5
  output le_due_push;
  output [LIST_W-1:0] le_due_list;

  // emitter lookup and kill at S5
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

  wire le_sb_hit;

  // A cascade CHECKIN waits until its register is empty. A link that landed
  // after the last MOVE result shows here, and the scoreboard covers the
  // links still in flight.
  wire le_casc_empty = ~st_co_valid[CO_CASC] |
    (st_co_entry[CO_CASC*ENTRY_W+ENTRY_COUNT_LSB+:COUNT_W] == {COUNT_W{1'b0}});
  wire le_move_valid_s2;
  wire [LIST_W-1:0] le_move_list_s2;

  // Arbitration
  mg_list_arbiter #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .fe_op_valid(fe_op_valid),
      .fe_op_code(fe_op_code),
      .fe_op_pair(fe_op_pair),
      .fe_urgent(fe_urgent),
      .fe_near_full(fe_near_full),
      .te_op_valid(te_op_valid),
      .te_op_code(te_op_code),
      .te_op_first(te_op_first),
      .te_op_chk(te_op_chk),
      .em_op_valid(em_op_valid),
      .em_op_first(em_op_first),
      .au_op_valid(au_op_valid),
      .au_op_guard(au_op_guard),
      .au_hold(au_hold),
      .le_sb_hit(le_sb_hit),
      .le_casc_empty(le_casc_empty),
      .le_fe_grant(le_fe_grant),
      .le_te_grant(le_te_grant),
      .le_em_grant(le_em_grant),
      .le_au_grant(le_au_grant)
  );

  // In-flight link scoreboard
  mg_list_scoreboard #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_scoreboard (
      .clk(clk),
      .rst_n(rst_n),
      .le_fe_grant(le_fe_grant),
      .fe_op_code(fe_op_code),
      .fe_op_list(fe_op_list),
      .le_te_grant(le_te_grant),
      .te_op_code(te_op_code),
      .te_op_list(te_op_list),
      .te_op_chk_lo(te_op_chk_lo),
      .te_op_chk_hi(te_op_chk_hi),
      .le_move_valid_s2(le_move_valid_s2),
      .le_move_list_s2(le_move_list_s2),
      .le_sb_hit(le_sb_hit)
  );

  // Pipeline
  mg_list_pipe #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_pipe (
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
      .au_scrub_live(au_scrub_live),
      .au_walk_prev(au_walk_prev),
      .au_walk_prev_valid(au_walk_prev_valid),
      .au_walk_mark(au_walk_mark),
      .au_walk_first(au_walk_first),
      .au_walk_first_valid(au_walk_first_valid),
      .au_walk_expect(au_walk_expect),
      .le_iss_valid(le_iss_valid),
      .le_iss_src(le_iss_src),
      .le_iss_code(le_iss_code),
      .le_iss_list(le_iss_list),
      .le_iss_key(le_iss_key),
      .le_iss_class(le_iss_class),
      .le_move_valid_s2(le_move_valid_s2),
      .le_move_list_s2(le_move_list_s2),
      .le_res_valid(le_res_valid),
      .le_res_src(le_res_src),
      .le_res_code(le_res_code),
      .le_res_status(le_res_status),
      .le_res_node(le_res_node),
      .le_res_em_node(le_res_em_node),
      .le_em_order_s4(le_em_order_s4),
      .le_res_gen(le_res_gen),
      .le_res_class(le_res_class),
      .le_res_key(le_res_key),
      .le_res_list(le_res_list),
      .le_res_head(le_res_head),
      .le_res_count(le_res_count),
      .le_res_last(le_res_last),
      .le_res_mark(le_res_mark),
      .le_walk_append(le_walk_append),
      .le_walk_unlink(le_walk_unlink),
      .le_walk_checkout(le_walk_checkout),
      .le_walk_mark(le_walk_mark),
      .le_walk_prev(le_walk_prev),
      .le_walk_next(le_walk_next),
      .le_walk_head(le_walk_head),
      .le_walk_tail(le_walk_tail),
      .le_due_push(le_due_push),
      .le_due_list(le_due_list),
      .le_q_valid(le_q_valid),
      .le_q_node(le_q_node),
      .le_q_gen(le_q_gen),
      .le_q_any_gen(le_q_any_gen),
      .em_q_live(em_q_live),
      .le_kill_valid(le_kill_valid),
      .le_kill_node(le_kill_node),
      .le_kill_gen(le_kill_gen),
      .le_kill_amend(le_kill_amend),
      .le_ns_rd_en(le_ns_rd_en),
      .le_ns_rd_node(le_ns_rd_node),
      .ns_next_code(ns_next_code),
      .ns_prev_code(ns_prev_code),
      .ns_info_code(ns_info_code),
      .le_ns_next_we(le_ns_next_we),
      .le_ns_next_addr(le_ns_next_addr),
      .le_ns_next_data(le_ns_next_data),
      .le_ns_prev_we(le_ns_prev_we),
      .le_ns_prev_addr(le_ns_prev_addr),
      .le_ns_prev_data(le_ns_prev_data),
      .le_ns_info_we(le_ns_info_we),
      .le_ns_info_addr(le_ns_info_addr),
      .le_ns_info_data(le_ns_info_data),
      .le_st_rd_en(le_st_rd_en),
      .le_st_rd_list(le_st_rd_list),
      .st_entry(st_entry),
      .st_sbe(st_sbe),
      .st_dbe(st_dbe),
      .le_st_wr_en(le_st_wr_en),
      .le_st_wr_list(le_st_wr_list),
      .le_st_wr_entry(le_st_wr_entry),
      .le_st_wr_kind(le_st_wr_kind),
      .le_st_wr_reg(le_st_wr_reg),
      .st_co_valid(st_co_valid),
      .st_co_list(st_co_list),
      .st_co_entry(st_co_entry),
      .le_st_co_we(le_st_co_we),
      .le_st_co_reg(le_st_co_reg),
      .le_st_co_entry(le_st_co_entry),
      .le_corrected(le_corrected),
      .le_uncorrectable(le_uncorrectable),
      .le_idle(le_idle)
  );

endmodule
