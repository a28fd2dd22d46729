// Mineola-GTD expiry sweeper top level
module mg_sweeper (
    clk,
    rst_n,
    time_ns,
    s_evt_tvalid,
    s_evt_tready,
    s_evt_tdata,
    s_evt_tlast,
    m_exp_tvalid,
    m_exp_tready,
    m_exp_tdata,
    m_exp_tlast,
    s_rsp_tvalid,
    s_rsp_tready,
    s_rsp_tdata,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq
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
  `include "mg_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [TIME_W-1:0] time_ns;
  input s_evt_tvalid;
  output s_evt_tready;
  input [EVT_W-1:0] s_evt_tdata;
  input s_evt_tlast;
  output m_exp_tvalid;
  input m_exp_tready;
  output [REQ_W-1:0] m_exp_tdata;
  output m_exp_tlast;
  input s_rsp_tvalid;
  output s_rsp_tready;
  input [RSP_W-1:0] s_rsp_tdata;
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [APB_AW-1:0] apb_paddr;
  input [APB_DW-1:0] apb_pwdata;
  output [APB_DW-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output irq;

  // reset
  wire sync_rst_n;

  // front end
  wire fe_op_valid;
  wire [LOP_W-1:0] fe_op_code;
  wire [NODE_AW-1:0] fe_op_node;
  wire [GEN_W-1:0] fe_op_gen;
  wire [LIST_W-1:0] fe_op_list;
  wire [CLASS_W-1:0] fe_op_class;
  wire [KEY_W-1:0] fe_op_key;
  wire fe_op_pair;
  wire fe_op_amend;
  wire [EVT_COUNT_W-1:0] fe_op_arrived;
  wire [NODE_AW-1:0] fe_reuse_node;
  wire fe_reused;
  wire [WIN_BITS-1:0] fe_reused_slot;
  wire em_reuse_hit;
  wire [GEN_W-1:0] em_reuse_gen;
  wire [WIN_BITS-1:0] em_reuse_slot;
  wire fe_urgent;
  wire fe_near_full;
  wire fe_snap_begin;
  wire fe_snap_end;
  wire fe_log_valid;
  wire [ERR_W-1:0] fe_log_code;
  wire [OPC_W-1:0] fe_log_opcode;
  wire [CLASS_W-1:0] fe_log_class;
  wire [SESS_W-1:0] fe_log_session;
  wire [GEN_W-1:0] fe_log_gen;
  wire [HANDLE_W-1:0] fe_log_handle;
  wire [DATE_W-1:0] fe_log_date;
  wire [31:0] fe_log_index;
  wire fe_cnt_event;
  wire fe_cnt_reject;
  wire fe_cnt_stale;
  wire [4:0] fe_skid_level;
  // Read by the emitter, whose input is connected on its own branch
  /* verilator lint_off UNUSEDSIGNAL */
  wire fe_evt_settled;
  /* verilator lint_on UNUSEDSIGNAL */

  // tick engine
  wire [TICK_W-1:0] te_now_tick;
  wire [TIME_W-1:0] te_edge_ns;
  wire te_time_locked;
  wire [TICK_W-1:0] te_cur;
  wire [TICK_W-PAGE_SHIFT-1:0] te_f0;
  wire [TICK_W-SUPER_SHIFT-1:0] te_f1;
  wire [TICK_W-HYPER_SHIFT-1:0] te_f2;
  wire te_catching_up;
  wire te_op_valid;
  wire [LOP_W-1:0] te_op_code;
  wire [NODE_AW-1:0] te_op_node;
  wire [LIST_W-1:0] te_op_list;
  wire te_op_chain;
  wire te_op_first;
  wire te_op_chk;
  wire [LIST_W-1:0] te_op_chk_lo;
  wire [LIST_W-1:0] te_op_chk_hi;
  wire te_st_fns_req;
  wire [1:0] te_st_fns_level;
  wire [L0_BITS-1:0] te_st_fns_start;

  // emitter
  wire em_op_valid;
  wire [LOP_W-1:0] em_op_code;
  wire [NODE_AW-1:0] em_op_node;
  wire [GEN_W-1:0] em_op_gen;
  wire [LIST_W-1:0] em_op_list;
  wire em_op_chain;
  wire em_op_first;
  wire em_q_live;
  wire em_pool_ret_valid;
  wire [LIST_W-1:0] em_pool_ret_list;
  wire em_l0_pending;
  wire em_l0_room;
  wire [L0_SLOTS-1:0] em_l0_queued;
  wire em_cnt_request;
  wire em_cnt_accept;
  wire em_cnt_stale_reject;
  wire em_cnt_protocol;
  wire em_cnt_dropped;
  wire [WIN_BITS:0] em_win_level;
  // The due lists waiting to be checked out, read by the cover checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DUE_AW:0] em_due_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DUE_AW:0] em_due_unretired;

  // session manager
  wire [SESSIONS-1:0] ss_open;
  wire [SESSIONS*LIST_W-1:0] ss_bucket_list;
  wire [DATES*LIST_W-1:0] ss_ring_list;
  wire [DATE_W-1:0] ss_date;
  wire [POOL_BITS:0] ss_pool_free;
  wire [SESSIONS-1:0] ss_bucket_drained;
  wire ss_overdue_valid;
  wire [LIST_W-1:0] ss_overdue_list;
  wire [SESSIONS-1:0] ss_reopen_valid;
  wire [SESSIONS*DATE_W-1:0] ss_reopen_age;
  wire [SESSIONS-1:0] ss_prev_valid;
  wire [SESSIONS*LIST_W-1:0] ss_prev_list;
  wire [SESSIONS-1:0] ss_prev_dated;
  wire [SESSIONS*DATE_W-1:0] ss_prev_age;

  // audit
  wire au_op_valid;
  wire [LOP_W-1:0] au_op_code;
  wire [NODE_AW-1:0] au_op_node;
  wire [LIST_W-1:0] au_op_list;
  wire [CLASS_W-1:0] au_op_step;
  wire au_op_guard;
  wire au_scrub_live;
  wire [NODE_AW-1:0] au_walk_prev;
  wire au_walk_prev_valid;
  wire au_walk_mark;
  wire [NODE_AW-1:0] au_walk_first;
  wire au_walk_first_valid;
  wire [COUNT_W-1:0] au_walk_expect;
  wire au_init_done;
  wire au_hold;
  wire au_defer;
  wire au_fault;
  wire au_clearing;
  wire au_rebuild_ready;
  wire au_snapshot;
  wire au_recovering;
  wire au_pipe_wait;
  wire [31:0] au_fault_info;
  wire au_cnt_scrub_list;
  wire au_cnt_scrub_mismatch;

  // registers
  wire rg_enable;
  wire rg_scrub_en;
  wire [15:0] rg_scrub_interval;
  wire rg_rebuild_req;
  wire rg_date_we;
  wire [DATE_W-1:0] rg_date_wdata;

  // list engine
  wire le_fe_grant;
  wire le_te_grant;
  wire le_em_grant;
  wire le_au_grant;
  wire le_iss_valid;
  wire [SRC_W-1:0] le_iss_src;
  wire [LOP_W-1:0] le_iss_code;
  wire [LIST_W-1:0] le_iss_list;
  wire [KEY_W-1:0] le_iss_key;
  // read by the tick engine's close queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CLASS_W-1:0] le_iss_class;
  /* verilator lint_on UNUSEDSIGNAL */
  wire le_res_valid;
  wire [SRC_W-1:0] le_res_src;
  wire [LOP_W-1:0] le_res_code;
  wire [RES_W-1:0] le_res_status;
  wire [NODE_AW-1:0] le_res_node;
  wire [NODE_AW-1:0] le_res_em_node;
  wire [GEN_W+NODE_AW-1:0] le_em_order_s4;
  wire [GEN_W-1:0] le_res_gen;
  wire [CLASS_W-1:0] le_res_class;
  wire [KEY_W-1:0] le_res_key;
  wire [LIST_W-1:0] le_res_list;
  wire [NODE_AW-1:0] le_res_head;
  wire [COUNT_W-1:0] le_res_count;
  wire le_res_last;
  wire le_res_mark;
  wire le_walk_append;
  wire le_walk_unlink;
  wire le_walk_checkout;
  wire le_walk_mark;
  wire [NODE_AW-1:0] le_walk_prev;
  wire [NODE_AW-1:0] le_walk_next;
  wire le_walk_head;
  wire le_walk_tail;
  wire le_due_push;
  wire [LIST_W-1:0] le_due_list;
  wire le_q_valid;
  wire [NODE_AW-1:0] le_q_node;
  wire [GEN_W-1:0] le_q_gen;
  wire le_q_any_gen;
  wire le_kill_valid;
  wire [NODE_AW-1:0] le_kill_node;
  wire [GEN_W-1:0] le_kill_gen;
  wire le_kill_amend;
  wire le_ns_rd_en;
  wire [NODE_AW-1:0] le_ns_rd_node;
  wire le_ns_next_we;
  wire [NODE_AW-1:0] le_ns_next_addr;
  wire [NODE_AW-1:0] le_ns_next_data;
  wire le_ns_prev_we;
  wire [NODE_AW-1:0] le_ns_prev_addr;
  wire [NODE_AW-1:0] le_ns_prev_data;
  wire le_ns_info_we;
  wire [NODE_AW-1:0] le_ns_info_addr;
  wire [INFO_W-1:0] le_ns_info_data;
  wire le_st_rd_en;
  wire [LIST_W-1:0] le_st_rd_list;
  wire le_st_wr_en;
  wire [LIST_W-1:0] le_st_wr_list;
  wire [ENTRY_W-1:0] le_st_wr_entry;
  wire [1:0] le_st_wr_kind;
  wire le_st_wr_reg;
  wire le_st_co_we;
  wire le_st_co_reg;
  wire [ENTRY_W-1:0] le_st_co_entry;
  wire le_corrected;
  wire le_uncorrectable;
  wire le_idle;

  // node store
  wire [PTR_CODE_W-1:0] ns_next_code;
  wire [PTR_CODE_W-1:0] ns_prev_code;
  wire [INFO_CODE_W-1:0] ns_info_code;

  // slot table
  wire [ENTRY_W-1:0] st_entry;
  wire st_sbe;
  wire st_dbe;
  wire [CO_COUNT-1:0] st_co_valid;
  wire [CO_COUNT*LIST_W-1:0] st_co_list;
  wire [CO_COUNT*ENTRY_W-1:0] st_co_entry;
  wire st_fns_valid;
  wire st_fns_found;
  wire [L0_BITS-1:0] st_fns_index;

  mg_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sync_rst_n)
  );

  mg_frontend #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_frontend (
      .clk              (clk),
      .rst_n            (sync_rst_n),
      .s_evt_tvalid     (s_evt_tvalid),
      .s_evt_tready     (s_evt_tready),
      .s_evt_tdata      (s_evt_tdata),
      .s_evt_tlast      (s_evt_tlast),
      .te_now_tick      (te_now_tick),
      .te_edge_ns       (te_edge_ns),
      .te_cur           (te_cur),
      .te_f0            (te_f0),
      .te_f1            (te_f1),
      .te_f2            (te_f2),
      .ss_open          (ss_open),
      .ss_bucket_list   (ss_bucket_list),
      .ss_ring_list     (ss_ring_list),
      .ss_date          (ss_date),
      .ss_pool_free     (ss_pool_free),
      .ss_bucket_drained(ss_bucket_drained),
      .ss_overdue_valid (ss_overdue_valid),
      .ss_overdue_list  (ss_overdue_list),
      .ss_reopen_valid  (ss_reopen_valid),
      .ss_reopen_age    (ss_reopen_age),
      .ss_prev_valid    (ss_prev_valid),
      .ss_prev_list     (ss_prev_list),
      .ss_prev_dated    (ss_prev_dated),
      .ss_prev_age      (ss_prev_age),
      .em_l0_queued     (em_l0_queued),
      .rg_enable        (rg_enable),
      .au_init_done     (au_init_done),
      .au_recovering    (au_recovering),
      .au_rebuild_ready (au_rebuild_ready),
      .au_snapshot      (au_snapshot),
      .au_pipe_wait     (au_pipe_wait),
      .fe_op_valid      (fe_op_valid),
      .fe_op_code       (fe_op_code),
      .fe_op_node       (fe_op_node),
      .fe_op_gen        (fe_op_gen),
      .fe_op_list       (fe_op_list),
      .fe_op_class      (fe_op_class),
      .fe_op_key        (fe_op_key),
      .fe_op_pair       (fe_op_pair),
      .fe_op_amend      (fe_op_amend),
      .fe_op_arrived    (fe_op_arrived),
      .fe_reuse_node    (fe_reuse_node),
      .em_reuse_hit     (em_reuse_hit),
      .em_reuse_gen     (em_reuse_gen),
      .em_reuse_slot    (em_reuse_slot),
      .fe_reused        (fe_reused),
      .fe_reused_slot   (fe_reused_slot),
      .fe_urgent        (fe_urgent),
      .fe_near_full     (fe_near_full),
      .le_fe_grant      (le_fe_grant),
      .le_res_valid     (le_res_valid),
      .le_res_src       (le_res_src),
      .le_res_status    (le_res_status),
      .fe_snap_begin    (fe_snap_begin),
      .fe_snap_end      (fe_snap_end),
      .fe_log_valid     (fe_log_valid),
      .fe_log_code      (fe_log_code),
      .fe_log_opcode    (fe_log_opcode),
      .fe_log_class     (fe_log_class),
      .fe_log_session   (fe_log_session),
      .fe_log_gen       (fe_log_gen),
      .fe_log_handle    (fe_log_handle),
      .fe_log_date      (fe_log_date),
      .fe_log_index     (fe_log_index),
      .fe_cnt_event     (fe_cnt_event),
      .fe_cnt_reject    (fe_cnt_reject),
      .fe_cnt_stale     (fe_cnt_stale),
      .fe_skid_level    (fe_skid_level),
      .fe_evt_settled   (fe_evt_settled)
  );

  mg_tick_engine #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_tick_engine (
      .clk            (clk),
      .rst_n          (sync_rst_n),
      .time_ns        (time_ns),
      .rg_enable      (rg_enable),
      .au_init_done   (au_init_done),
      .au_hold        (au_defer),
      .te_now_tick    (te_now_tick),
      .te_edge_ns     (te_edge_ns),
      .te_time_locked (te_time_locked),
      .te_cur         (te_cur),
      .te_f0          (te_f0),
      .te_f1          (te_f1),
      .te_f2          (te_f2),
      .te_catching_up (te_catching_up),
      .te_op_valid    (te_op_valid),
      .te_op_code     (te_op_code),
      .te_op_node     (te_op_node),
      .te_op_list     (te_op_list),
      .te_op_chain    (te_op_chain),
      .te_op_first    (te_op_first),
      .te_op_chk      (te_op_chk),
      .te_op_chk_lo   (te_op_chk_lo),
      .te_op_chk_hi   (te_op_chk_hi),
      .le_te_grant    (le_te_grant),
      .le_res_valid   (le_res_valid),
      .le_res_src     (le_res_src),
      .le_res_code    (le_res_code),
      .le_res_status  (le_res_status),
      .le_res_head    (le_res_head),
      .le_res_count   (le_res_count),
      .te_st_fns_req  (te_st_fns_req),
      .te_st_fns_level(te_st_fns_level),
      .te_st_fns_start(te_st_fns_start),
      .st_fns_valid   (st_fns_valid),
      .st_fns_found   (st_fns_found),
      .st_fns_index   (st_fns_index),
      .st_co_entry    (st_co_entry),
      .em_l0_pending  (em_l0_pending),
      .em_l0_room     (em_l0_room),
      .le_iss_valid   (le_iss_valid),
      .le_iss_src     (le_iss_src),
      .le_iss_code    (le_iss_code),
      .le_iss_list    (le_iss_list),
      .le_iss_key     (le_iss_key),
      .le_iss_class   (le_iss_class),
      .ss_bucket_list (ss_bucket_list)
  );

  mg_emitter #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_emitter (
      .clk                (clk),
      .rst_n              (sync_rst_n),
      .m_exp_tvalid       (m_exp_tvalid),
      .m_exp_tready       (m_exp_tready),
      .m_exp_tdata        (m_exp_tdata),
      .m_exp_tlast        (m_exp_tlast),
      .s_rsp_tvalid       (s_rsp_tvalid),
      .s_rsp_tready       (s_rsp_tready),
      .s_rsp_tdata        (s_rsp_tdata),
      .s_evt_tvalid       (s_evt_tvalid),
      .s_evt_tready       (s_evt_tready),
      .s_evt_tlast        (s_evt_tlast),
      .fe_evt_settled     (fe_evt_settled),
      .le_fe_grant        (le_fe_grant),
      .fe_op_arrived      (fe_op_arrived),
      .em_op_valid        (em_op_valid),
      .em_op_code         (em_op_code),
      .em_op_node         (em_op_node),
      .em_op_gen          (em_op_gen),
      .em_op_list         (em_op_list),
      .em_op_chain        (em_op_chain),
      .em_op_first        (em_op_first),
      .le_em_grant        (le_em_grant),
      .le_res_valid       (le_res_valid),
      .le_res_src         (le_res_src),
      .le_res_code        (le_res_code),
      .le_res_status      (le_res_status),
      .le_res_node        (le_res_em_node),
      .le_res_gen         (le_res_gen),
      .le_res_class       (le_res_class),
      .le_res_key         (le_res_key),
      .le_res_list        (le_res_list),
      .le_res_head        (le_res_head),
      .le_res_count       (le_res_count),
      .le_em_order_s4     (le_em_order_s4),
      .le_due_push        (le_due_push),
      .le_due_list        (le_due_list),
      .le_q_valid         (le_q_valid),
      .le_q_node          (le_q_node),
      .le_q_gen           (le_q_gen),
      .le_q_any_gen       (le_q_any_gen),
      .em_q_live          (em_q_live),
      .le_kill_valid      (le_kill_valid),
      .le_kill_node       (le_kill_node),
      .le_kill_gen        (le_kill_gen),
      .le_kill_amend      (le_kill_amend),
      .fe_reuse_node      (fe_reuse_node),
      .em_reuse_hit       (em_reuse_hit),
      .em_reuse_gen       (em_reuse_gen),
      .em_reuse_slot      (em_reuse_slot),
      .fe_reused          (fe_reused),
      .fe_reused_slot     (fe_reused_slot),
      .te_cur             (te_cur),
      .au_hold            (au_defer),
      .fe_snap_begin      (fe_snap_begin),
      .fe_snap_end        (fe_snap_end),
      .ss_overdue_valid   (ss_overdue_valid),
      .ss_overdue_list    (ss_overdue_list),
      .em_pool_ret_valid  (em_pool_ret_valid),
      .em_pool_ret_list   (em_pool_ret_list),
      .em_l0_pending      (em_l0_pending),
      .em_l0_room         (em_l0_room),
      .em_l0_queued       (em_l0_queued),
      .em_cnt_request     (em_cnt_request),
      .em_cnt_accept      (em_cnt_accept),
      .em_cnt_stale_reject(em_cnt_stale_reject),
      .em_cnt_protocol    (em_cnt_protocol),
      .em_cnt_dropped     (em_cnt_dropped),
      .em_win_level       (em_win_level),
      .em_due_level       (em_due_level),
      .em_due_unretired   (em_due_unretired)
  );

  mg_session #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_session (
      .clk              (clk),
      .rst_n            (sync_rst_n),
      .le_iss_valid     (le_iss_valid),
      .le_iss_src       (le_iss_src),
      .le_iss_code      (le_iss_code),
      .le_iss_list      (le_iss_list),
      .le_iss_key       (le_iss_key),
      .em_pool_ret_valid(em_pool_ret_valid),
      .em_pool_ret_list (em_pool_ret_list),
      .rg_date_we       (rg_date_we),
      .rg_date_wdata    (rg_date_wdata),
      .fe_snap_begin    (fe_snap_begin),
      .fe_snap_end      (fe_snap_end),
      .ss_open          (ss_open),
      .ss_bucket_list   (ss_bucket_list),
      .ss_ring_list     (ss_ring_list),
      .ss_date          (ss_date),
      .ss_pool_free     (ss_pool_free),
      .ss_bucket_drained(ss_bucket_drained),
      .ss_overdue_valid (ss_overdue_valid),
      .ss_overdue_list  (ss_overdue_list),
      .ss_reopen_valid  (ss_reopen_valid),
      .ss_reopen_age    (ss_reopen_age),
      .ss_prev_valid    (ss_prev_valid),
      .ss_prev_list     (ss_prev_list),
      .ss_prev_dated    (ss_prev_dated),
      .ss_prev_age      (ss_prev_age)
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
      .rst_n                (sync_rst_n),
      .au_op_valid          (au_op_valid),
      .au_op_code           (au_op_code),
      .au_op_node           (au_op_node),
      .au_op_list           (au_op_list),
      .au_op_step           (au_op_step),
      .au_op_guard          (au_op_guard),
      .le_au_grant          (le_au_grant),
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
      .te_time_locked       (te_time_locked),
      .rg_rebuild_req       (rg_rebuild_req),
      .rg_scrub_en          (rg_scrub_en),
      .rg_scrub_interval    (rg_scrub_interval),
      .fe_snap_begin        (fe_snap_begin),
      .fe_snap_end          (fe_snap_end),
      .au_init_done         (au_init_done),
      .au_hold              (au_hold),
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
      .au_pipe_wait         (au_pipe_wait),
      .au_fault_info        (au_fault_info),
      .au_cnt_scrub_list    (au_cnt_scrub_list),
      .au_cnt_scrub_mismatch(au_cnt_scrub_mismatch)
  );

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
      .clk                (clk),
      .rst_n              (sync_rst_n),
      .fe_op_valid        (fe_op_valid),
      .fe_op_code         (fe_op_code),
      .fe_op_node         (fe_op_node),
      .fe_op_gen          (fe_op_gen),
      .fe_op_list         (fe_op_list),
      .fe_op_class        (fe_op_class),
      .fe_op_key          (fe_op_key),
      .fe_op_pair         (fe_op_pair),
      .fe_op_amend        (fe_op_amend),
      .fe_urgent          (fe_urgent),
      .fe_near_full       (fe_near_full),
      .le_fe_grant        (le_fe_grant),
      .te_op_valid        (te_op_valid),
      .te_op_code         (te_op_code),
      .te_op_node         (te_op_node),
      .te_op_list         (te_op_list),
      .te_op_chain        (te_op_chain),
      .te_op_first        (te_op_first),
      .te_op_chk          (te_op_chk),
      .te_op_chk_lo       (te_op_chk_lo),
      .te_op_chk_hi       (te_op_chk_hi),
      .le_te_grant        (le_te_grant),
      .em_op_valid        (em_op_valid),
      .em_op_code         (em_op_code),
      .em_op_node         (em_op_node),
      .em_op_gen          (em_op_gen),
      .em_op_list         (em_op_list),
      .em_op_chain        (em_op_chain),
      .em_op_first        (em_op_first),
      .le_em_grant        (le_em_grant),
      .au_op_valid        (au_op_valid),
      .au_op_code         (au_op_code),
      .au_op_node         (au_op_node),
      .au_op_list         (au_op_list),
      .au_op_step         (au_op_step),
      .au_op_guard        (au_op_guard),
      .le_au_grant        (le_au_grant),
      .au_hold            (au_hold),
      .au_scrub_live      (au_scrub_live),
      .au_walk_prev       (au_walk_prev),
      .au_walk_prev_valid (au_walk_prev_valid),
      .au_walk_mark       (au_walk_mark),
      .au_walk_first      (au_walk_first),
      .au_walk_first_valid(au_walk_first_valid),
      .au_walk_expect     (au_walk_expect),
      .le_iss_valid       (le_iss_valid),
      .le_iss_src         (le_iss_src),
      .le_iss_code        (le_iss_code),
      .le_iss_list        (le_iss_list),
      .le_iss_key         (le_iss_key),
      .le_iss_class       (le_iss_class),
      .le_res_valid       (le_res_valid),
      .le_res_src         (le_res_src),
      .le_res_code        (le_res_code),
      .le_res_status      (le_res_status),
      .le_res_node        (le_res_node),
      .le_res_em_node     (le_res_em_node),
      .le_em_order_s4     (le_em_order_s4),
      .le_res_gen         (le_res_gen),
      .le_res_class       (le_res_class),
      .le_res_key         (le_res_key),
      .le_res_list        (le_res_list),
      .le_res_head        (le_res_head),
      .le_res_count       (le_res_count),
      .le_res_last        (le_res_last),
      .le_res_mark        (le_res_mark),
      .le_walk_append     (le_walk_append),
      .le_walk_unlink     (le_walk_unlink),
      .le_walk_checkout   (le_walk_checkout),
      .le_walk_mark       (le_walk_mark),
      .le_walk_prev       (le_walk_prev),
      .le_walk_next       (le_walk_next),
      .le_walk_head       (le_walk_head),
      .le_walk_tail       (le_walk_tail),
      .le_due_push        (le_due_push),
      .le_due_list        (le_due_list),
      .le_q_valid         (le_q_valid),
      .le_q_node          (le_q_node),
      .le_q_gen           (le_q_gen),
      .le_q_any_gen       (le_q_any_gen),
      .em_q_live          (em_q_live),
      .le_kill_valid      (le_kill_valid),
      .le_kill_node       (le_kill_node),
      .le_kill_gen        (le_kill_gen),
      .le_kill_amend      (le_kill_amend),
      .le_ns_rd_en        (le_ns_rd_en),
      .le_ns_rd_node      (le_ns_rd_node),
      .ns_next_code       (ns_next_code),
      .ns_prev_code       (ns_prev_code),
      .ns_info_code       (ns_info_code),
      .le_ns_next_we      (le_ns_next_we),
      .le_ns_next_addr    (le_ns_next_addr),
      .le_ns_next_data    (le_ns_next_data),
      .le_ns_prev_we      (le_ns_prev_we),
      .le_ns_prev_addr    (le_ns_prev_addr),
      .le_ns_prev_data    (le_ns_prev_data),
      .le_ns_info_we      (le_ns_info_we),
      .le_ns_info_addr    (le_ns_info_addr),
      .le_ns_info_data    (le_ns_info_data),
      .le_st_rd_en        (le_st_rd_en),
      .le_st_rd_list      (le_st_rd_list),
      .st_entry           (st_entry),
      .st_sbe             (st_sbe),
      .st_dbe             (st_dbe),
      .le_st_wr_en        (le_st_wr_en),
      .le_st_wr_list      (le_st_wr_list),
      .le_st_wr_entry     (le_st_wr_entry),
      .le_st_wr_kind      (le_st_wr_kind),
      .le_st_wr_reg       (le_st_wr_reg),
      .st_co_valid        (st_co_valid),
      .st_co_list         (st_co_list),
      .st_co_entry        (st_co_entry),
      .le_st_co_we        (le_st_co_we),
      .le_st_co_reg       (le_st_co_reg),
      .le_st_co_entry     (le_st_co_entry),
      .le_corrected       (le_corrected),
      .le_uncorrectable   (le_uncorrectable),
      .le_idle            (le_idle)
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
      .rst_n          (sync_rst_n),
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
      .rst_n          (sync_rst_n),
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

  mg_regs #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (sync_rst_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .irq                  (irq),
      .rg_enable            (rg_enable),
      .rg_scrub_en          (rg_scrub_en),
      .rg_scrub_interval    (rg_scrub_interval),
      .rg_rebuild_req       (rg_rebuild_req),
      .rg_date_we           (rg_date_we),
      .rg_date_wdata        (rg_date_wdata),
      .au_init_done         (au_init_done),
      .au_fault             (au_fault),
      .au_clearing          (au_clearing),
      .au_rebuild_ready     (au_rebuild_ready),
      .au_snapshot          (au_snapshot),
      .au_fault_info        (au_fault_info),
      .au_cnt_scrub_list    (au_cnt_scrub_list),
      .au_cnt_scrub_mismatch(au_cnt_scrub_mismatch),
      .te_catching_up       (te_catching_up),
      .te_cur               (te_cur),
      .te_now_tick          (te_now_tick),
      .ss_date              (ss_date),
      .ss_open              (ss_open),
      .ss_pool_free         (ss_pool_free),
      .em_win_level         (em_win_level),
      .em_due_unretired     (em_due_unretired),
      .em_cnt_request       (em_cnt_request),
      .em_cnt_accept        (em_cnt_accept),
      .em_cnt_stale_reject  (em_cnt_stale_reject),
      .em_cnt_protocol      (em_cnt_protocol),
      .em_cnt_dropped       (em_cnt_dropped),
      .fe_skid_level        (fe_skid_level),
      .fe_log_valid         (fe_log_valid),
      .fe_log_code          (fe_log_code),
      .fe_log_opcode        (fe_log_opcode),
      .fe_log_class         (fe_log_class),
      .fe_log_session       (fe_log_session),
      .fe_log_gen           (fe_log_gen),
      .fe_log_handle        (fe_log_handle),
      .fe_log_date          (fe_log_date),
      .fe_log_index         (fe_log_index),
      .fe_cnt_event         (fe_cnt_event),
      .fe_cnt_reject        (fe_cnt_reject),
      .fe_cnt_stale         (fe_cnt_stale),
      .le_corrected         (le_corrected),
      .le_uncorrectable     (le_uncorrectable)
  );

endmodule
