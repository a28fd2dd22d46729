// List engine unit top: engine, node store, slot table and audit unit as wired in mg_sweeper

module tb_list_top #(
  parameter NODE_AW = 16,
  parameter L0_BITS = 8,
  parameter L1_BITS = 6,
  parameter L2_BITS = 6,
  parameter L3_BITS = 6,
  parameter POOL_BITS = 6,
  parameter SESS_BITS = 3,
  parameter DATE_BITS = 5,
  parameter WIN_BITS = 5
) (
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
  le_au_grant,
  au_hold,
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
  le_res_gen,
  le_res_class,
  le_res_key,
  le_res_list,
  le_res_head,
  le_res_count,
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
  st_co_valid,
  st_co_list,
  st_co_entry,
  te_st_fns_req,
  te_st_fns_level,
  te_st_fns_start,
  st_fns_valid,
  st_fns_found,
  st_fns_index,
  le_corrected,
  le_uncorrectable,
  le_idle,
  au_sel,
  rg_scrub_en,
  rg_scrub_interval,
  rg_rebuild_req,
  fe_snap_begin,
  fe_snap_end,
  au_q_valid,
  au_q_code,
  au_q_node,
  au_q_list,
  au_q_step,
  au_q_guard,
  au_q_hold,
  au_q_prev,
  au_q_prev_valid,
  au_init_done,
  au_fault,
  au_rebuild_ready,
  au_fault_info,
  au_cnt_scrub_list,
  au_cnt_scrub_mismatch,
  le_res_last,
  le_res_mark
);
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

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

  input em_op_valid;
  input [LOP_W-1:0] em_op_code;
  input [NODE_AW-1:0] em_op_node;
  input [GEN_W-1:0] em_op_gen;
  input [LIST_W-1:0] em_op_list;
  input em_op_chain;
  input em_op_first;
  output le_em_grant;

  input au_op_valid;
  input [LOP_W-1:0] au_op_code;
  input [NODE_AW-1:0] au_op_node;
  input [LIST_W-1:0] au_op_list;
  output le_au_grant;
  input au_hold;

  output le_iss_valid;
  output [SRC_W-1:0] le_iss_src;
  output [LOP_W-1:0] le_iss_code;
  output [LIST_W-1:0] le_iss_list;
  output [KEY_W-1:0] le_iss_key;
  output [CLASS_W-1:0] le_iss_class;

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

  output [CO_COUNT-1:0] st_co_valid;
  output [CO_COUNT*LIST_W-1:0] st_co_list;
  output [CO_COUNT*ENTRY_W-1:0] st_co_entry;

  input te_st_fns_req;
  input [1:0] te_st_fns_level;
  input [L0_BITS-1:0] te_st_fns_start;
  output st_fns_valid;
  output st_fns_found;
  output [L0_BITS-1:0] st_fns_index;

  output le_corrected;
  output le_uncorrectable;
  output le_idle;

  // audit unit, which drives the audit port while au_sel is set
  input au_sel;
  input rg_scrub_en;
  input [15:0] rg_scrub_interval;
  input rg_rebuild_req;
  input fe_snap_begin;
  input fe_snap_end;
  output au_q_valid;
  output [LOP_W-1:0] au_q_code;
  output [NODE_AW-1:0] au_q_node;
  output [LIST_W-1:0] au_q_list;
  output [CLASS_W-1:0] au_q_step;
  output au_q_guard;
  output au_q_hold;
  output [NODE_AW-1:0] au_q_prev;
  output au_q_prev_valid;
  output au_init_done;
  output au_fault;
  output au_rebuild_ready;
  output [31:0] au_fault_info;
  output au_cnt_scrub_list;
  output au_cnt_scrub_mismatch;
  output le_res_last;
  output le_res_mark;

  wire le_au_grant_engine;
  wire au_scrub_live;
  wire au_walk_mark;
  wire [NODE_AW-1:0] au_walk_prev;
  wire au_walk_prev_valid;
  wire [NODE_AW-1:0] au_walk_first;
  wire au_walk_first_valid;
  wire [COUNT_W-1:0] au_walk_expect;
  wire le_walk_append;
  wire le_walk_unlink;
  wire le_walk_checkout;
  wire le_walk_mark;
  wire [NODE_AW-1:0] le_walk_prev;
  wire [NODE_AW-1:0] le_walk_next;
  wire le_walk_head;
  wire le_walk_tail;
  /* verilator lint_off UNUSEDSIGNAL */
  wire au_defer;
  wire au_clearing;
  wire au_snapshot;
  wire au_recovering;
  /* verilator lint_on UNUSEDSIGNAL */

  assign le_au_grant = le_au_grant_engine;

  // The back pointer that a step issued now carries
  assign au_q_prev = u_audit.au_walk_prev_next;
  assign au_q_prev_valid = u_audit.au_walk_prev_valid_next;

  // node store bus
  wire le_ns_rd_en;
  wire [NODE_AW-1:0] le_ns_rd_node;
  wire [PTR_CODE_W-1:0] ns_next_code;
  wire [PTR_CODE_W-1:0] ns_prev_code;
  wire [INFO_CODE_W-1:0] ns_info_code;
  wire le_ns_next_we;
  wire [NODE_AW-1:0] le_ns_next_addr;
  wire [NODE_AW-1:0] le_ns_next_data;
  wire le_ns_prev_we;
  wire [NODE_AW-1:0] le_ns_prev_addr;
  wire [NODE_AW-1:0] le_ns_prev_data;
  wire le_ns_info_we;
  wire [NODE_AW-1:0] le_ns_info_addr;
  wire [INFO_W-1:0] le_ns_info_data;

  // slot table bus
  wire le_st_rd_en;
  wire [LIST_W-1:0] le_st_rd_list;
  wire [ENTRY_W-1:0] st_entry;
  wire st_sbe;
  wire st_dbe;
  wire le_st_wr_en;
  wire [LIST_W-1:0] le_st_wr_list;
  wire [ENTRY_W-1:0] le_st_wr_entry;
  wire [1:0] le_st_wr_kind;
  wire le_st_wr_reg;
  wire le_st_co_we;
  wire le_st_co_reg;
  wire [ENTRY_W-1:0] le_st_co_entry;

  mg_list_engine #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
  ) u_list_engine (
    .clk             (clk),
    .rst_n           (rst_n),
    .fe_op_valid     (fe_op_valid),
    .fe_op_code      (fe_op_code),
    .fe_op_node      (fe_op_node),
    .fe_op_gen       (fe_op_gen),
    .fe_op_list      (fe_op_list),
    .fe_op_class     (fe_op_class),
    .fe_op_key       (fe_op_key),
    .fe_op_pair      (fe_op_pair),
    .fe_op_amend     (fe_op_amend),
    .fe_urgent       (fe_urgent),
    .fe_near_full    (fe_near_full),
    .le_fe_grant     (le_fe_grant),
    .te_op_valid     (te_op_valid),
    .te_op_code      (te_op_code),
    .te_op_node      (te_op_node),
    .te_op_list      (te_op_list),
    .te_op_chain     (te_op_chain),
    .te_op_first     (te_op_first),
    .te_op_chk       (te_op_chk),
    .te_op_chk_lo    (te_op_chk_lo),
    .te_op_chk_hi    (te_op_chk_hi),
    .le_te_grant     (le_te_grant),
    .em_op_valid     (em_op_valid),
    .em_op_code      (em_op_code),
    .em_op_node      (em_op_node),
    .em_op_gen       (em_op_gen),
    .em_op_list      (em_op_list),
    .em_op_chain     (em_op_chain),
    .em_op_first     (em_op_first),
    .le_em_grant     (le_em_grant),
    .au_op_valid     (au_sel ? au_q_valid : au_op_valid),
    .au_op_code      (au_sel ? au_q_code : au_op_code),
    .au_op_node      (au_sel ? au_q_node : au_op_node),
    .au_op_list      (au_sel ? au_q_list : au_op_list),
    .au_op_step      (au_sel ? au_q_step : 2'd0),
    .au_op_guard     (au_sel & au_q_guard),
    .le_au_grant     (le_au_grant_engine),
    .au_hold         (au_sel ? au_q_hold : au_hold),
    .au_scrub_live   (au_scrub_live),
    .au_walk_prev    (au_walk_prev),
    .au_walk_prev_valid(au_walk_prev_valid),
    .au_walk_mark    (au_walk_mark),
    .au_walk_first   (au_walk_first),
    .au_walk_first_valid(au_walk_first_valid),
    .au_walk_expect  (au_walk_expect),
    .le_iss_valid    (le_iss_valid),
    .le_iss_src      (le_iss_src),
    .le_iss_code     (le_iss_code),
    .le_iss_list     (le_iss_list),
    .le_iss_key      (le_iss_key),
    .le_iss_class    (le_iss_class),
    .le_res_valid    (le_res_valid),
    .le_res_src      (le_res_src),
    .le_res_code     (le_res_code),
    .le_res_status   (le_res_status),
    .le_res_node     (le_res_node),
    .le_res_gen      (le_res_gen),
    .le_res_class    (le_res_class),
    .le_res_key      (le_res_key),
    .le_res_list     (le_res_list),
    .le_res_head     (le_res_head),
    .le_res_count    (le_res_count),
    .le_res_last     (le_res_last),
    .le_res_mark     (le_res_mark),
    .le_walk_append  (le_walk_append),
    .le_walk_unlink  (le_walk_unlink),
    .le_walk_checkout(le_walk_checkout),
    .le_walk_mark    (le_walk_mark),
    .le_walk_prev    (le_walk_prev),
    .le_walk_next    (le_walk_next),
    .le_walk_head    (le_walk_head),
    .le_walk_tail    (le_walk_tail),
    .le_due_push     (le_due_push),
    .le_due_list     (le_due_list),
    .le_q_valid      (le_q_valid),
    .le_q_node       (le_q_node),
    .le_q_gen        (le_q_gen),
    .le_q_any_gen    (le_q_any_gen),
    .em_q_live       (em_q_live),
    .le_kill_valid   (le_kill_valid),
    .le_kill_node    (le_kill_node),
    .le_kill_gen     (le_kill_gen),
    .le_kill_amend   (le_kill_amend),
    .le_ns_rd_en     (le_ns_rd_en),
    .le_ns_rd_node   (le_ns_rd_node),
    .ns_next_code    (ns_next_code),
    .ns_prev_code    (ns_prev_code),
    .ns_info_code    (ns_info_code),
    .le_ns_next_we   (le_ns_next_we),
    .le_ns_next_addr (le_ns_next_addr),
    .le_ns_next_data (le_ns_next_data),
    .le_ns_prev_we   (le_ns_prev_we),
    .le_ns_prev_addr (le_ns_prev_addr),
    .le_ns_prev_data (le_ns_prev_data),
    .le_ns_info_we   (le_ns_info_we),
    .le_ns_info_addr (le_ns_info_addr),
    .le_ns_info_data (le_ns_info_data),
    .le_st_rd_en     (le_st_rd_en),
    .le_st_rd_list   (le_st_rd_list),
    .st_entry        (st_entry),
    .st_sbe          (st_sbe),
    .st_dbe          (st_dbe),
    .le_st_wr_en     (le_st_wr_en),
    .le_st_wr_list   (le_st_wr_list),
    .le_st_wr_entry  (le_st_wr_entry),
    .le_st_wr_kind   (le_st_wr_kind),
    .le_st_wr_reg    (le_st_wr_reg),
    .st_co_valid     (st_co_valid),
    .st_co_list      (st_co_list),
    .st_co_entry     (st_co_entry),
    .le_st_co_we     (le_st_co_we),
    .le_st_co_reg    (le_st_co_reg),
    .le_st_co_entry  (le_st_co_entry),
    .le_corrected    (le_corrected),
    .le_uncorrectable(le_uncorrectable),
    .le_idle         (le_idle)
  );

  mg_node_store #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
  ) u_node_store (
    .clk            (clk),
    .rst_n          (rst_n),
    .le_ns_rd_en    (le_ns_rd_en),
    .le_ns_rd_node  (le_ns_rd_node),
    .ns_next_code   (ns_next_code),
    .ns_prev_code   (ns_prev_code),
    .ns_info_code   (ns_info_code),
    .le_ns_next_we  (le_ns_next_we),
    .le_ns_next_addr(le_ns_next_addr),
    .le_ns_next_data(le_ns_next_data),
    .le_ns_prev_we  (le_ns_prev_we),
    .le_ns_prev_addr(le_ns_prev_addr),
    .le_ns_prev_data(le_ns_prev_data),
    .le_ns_info_we  (le_ns_info_we),
    .le_ns_info_addr(le_ns_info_addr),
    .le_ns_info_data(le_ns_info_data)
  );

  mg_slot_table #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
  ) u_slot_table (
    .clk            (clk),
    .rst_n          (rst_n),
    .le_st_rd_en    (le_st_rd_en),
    .le_st_rd_list  (le_st_rd_list),
    .st_entry       (st_entry),
    .st_sbe         (st_sbe),
    .st_dbe         (st_dbe),
    .le_st_wr_en    (le_st_wr_en),
    .le_st_wr_list  (le_st_wr_list),
    .le_st_wr_entry (le_st_wr_entry),
    .le_st_wr_kind  (le_st_wr_kind),
    .le_st_wr_reg   (le_st_wr_reg),
    .st_co_valid    (st_co_valid),
    .st_co_list     (st_co_list),
    .st_co_entry    (st_co_entry),
    .le_st_co_we    (le_st_co_we),
    .le_st_co_reg   (le_st_co_reg),
    .le_st_co_entry (le_st_co_entry),
    .te_st_fns_req  (te_st_fns_req),
    .te_st_fns_level(te_st_fns_level),
    .te_st_fns_start(te_st_fns_start),
    .st_fns_valid   (st_fns_valid),
    .st_fns_found   (st_fns_found),
    .st_fns_index   (st_fns_index)
  );

  mg_audit #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
  ) u_audit (
    .clk                  (clk),
    .rst_n                (rst_n),
    .au_op_valid          (au_q_valid),
    .au_op_code           (au_q_code),
    .au_op_node           (au_q_node),
    .au_op_list           (au_q_list),
    .au_op_step           (au_q_step),
    .au_op_guard          (au_q_guard),
    .le_au_grant          (le_au_grant_engine & au_sel),
    .le_res_valid         (le_res_valid),
    .le_res_src           (le_res_src),
    .le_res_code          (le_res_code),
    .le_res_status        (le_res_status),
    .le_res_node          (le_res_node),
    .le_res_list          (le_res_list),
    .le_res_head          (le_res_head),
    .le_res_last          (le_res_last),
    .le_res_mark          (le_res_mark),
    .le_walk_append       (le_walk_append),
    .le_walk_unlink       (le_walk_unlink),
    .le_walk_checkout     (le_walk_checkout),
    .le_walk_mark         (le_walk_mark),
    .le_walk_prev         (le_walk_prev),
    .le_walk_next         (le_walk_next),
    .le_walk_head         (le_walk_head),
    .le_walk_tail         (le_walk_tail),
    .le_idle              (le_idle),
    .te_time_locked       (1'b1),
    .rg_rebuild_req       (rg_rebuild_req),
    .rg_scrub_en          (rg_scrub_en),
    .rg_scrub_interval    (rg_scrub_interval),
    .fe_snap_begin        (fe_snap_begin),
    .fe_snap_end          (fe_snap_end),
    .au_init_done         (au_init_done),
    .au_hold              (au_q_hold),
    .au_scrub_live        (au_scrub_live),
    .au_walk_prev         (au_walk_prev),
    .au_walk_prev_valid   (au_walk_prev_valid),
    .au_walk_mark         (au_walk_mark),
    .au_walk_first        (au_walk_first),
    .au_walk_first_valid  (au_walk_first_valid),
    .au_walk_expect       (au_walk_expect),
    .au_defer             (au_defer),
    .au_fault             (au_fault),
    .au_clearing          (au_clearing),
    .au_rebuild_ready     (au_rebuild_ready),
    .au_snapshot          (au_snapshot),
    .au_recovering        (au_recovering),
    .au_fault_info        (au_fault_info),
    .au_cnt_scrub_list    (au_cnt_scrub_list),
    .au_cnt_scrub_mismatch(au_cnt_scrub_mismatch)
  );

endmodule
