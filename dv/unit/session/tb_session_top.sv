// Session manager with a placement block reading its bindings and history
module tb_session_top (
    clk,
    rst_n,
    le_iss_valid,
    le_iss_src,
    le_iss_code,
    le_iss_list,
    le_iss_key,
    em_pool_ret_valid,
    em_pool_ret_list,
    rg_date_we,
    rg_date_wdata,
    fe_snap_begin,
    fe_snap_end,
    ss_open,
    ss_bucket_list,
    ss_ring_list,
    ss_date,
    ss_pool_free,
    ss_overdue_valid,
    ss_overdue_list,
    ss_reopen_valid,
    ss_reopen_age,
    ss_prev_valid,
    ss_prev_list,
    ss_prev_dated,
    ss_prev_age,
    rec_opcode,
    rec_class,
    rec_session,
    rec_date,
    rec_code,
    rec_list,
    rec_key,
    rec_class_out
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

  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input le_iss_valid;
  input [SRC_W-1:0] le_iss_src;
  input [LOP_W-1:0] le_iss_code;
  input [LIST_W-1:0] le_iss_list;
  input [KEY_W-1:0] le_iss_key;
  input em_pool_ret_valid;
  input [LIST_W-1:0] em_pool_ret_list;
  input rg_date_we;
  input [DATE_W-1:0] rg_date_wdata;
  input fe_snap_begin;
  input fe_snap_end;
  output [SESSIONS-1:0] ss_open;
  output [SESSIONS*LIST_W-1:0] ss_bucket_list;
  output [DATES*LIST_W-1:0] ss_ring_list;
  output [DATE_W-1:0] ss_date;
  output [POOL_BITS:0] ss_pool_free;
  output ss_overdue_valid;
  output [LIST_W-1:0] ss_overdue_list;
  output [SESSIONS-1:0] ss_reopen_valid;
  output [SESSIONS*DATE_W-1:0] ss_reopen_age;
  output [SESSIONS-1:0] ss_prev_valid;
  output [SESSIONS*LIST_W-1:0] ss_prev_list;
  output [SESSIONS-1:0] ss_prev_dated;
  output [SESSIONS*DATE_W-1:0] ss_prev_age;
  input [OPC_W-1:0] rec_opcode;
  input [CLASS_W-1:0] rec_class;
  input [SESS_W-1:0] rec_session;
  input [DATE_W-1:0] rec_date;
  output [ERR_W-1:0] rec_code;
  output [LIST_W-1:0] rec_list;
  output [KEY_W-1:0] rec_key;
  output [CLASS_W-1:0] rec_class_out;

  wire [SESSIONS-1:0] ss_bucket_drained;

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
      .rst_n            (rst_n),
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

  // Records are DAY or GTD, so the wheel inputs are never used.
  // The marker decision is not part of this test.
  /* verilator lint_off UNUSEDSIGNAL */
  wire marker_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  mg_fe_place #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_place (
      .fe_framing        (1'b0),
      .fe_opcode_bad     (1'b0),
      .fe_handle_bad     (1'b0),
      .fe_class_bad      (rec_class == 2'd3),
      .fe_opcode         (rec_opcode),
      .fe_class          (rec_class),
      .fe_session        (rec_session),
      .fe_date           (rec_date),
      .fe_tick           ({TICK_W{1'b0}}),
      .fe_far_pos        (1'b0),
      .fe_far_neg        (1'b0),
      .fe_enabled        (1'b1),
      .au_recovering     (rec_opcode == OPC_SNAP_ORDER),
      .au_rebuild_ready  (1'b0),
      .au_snapshot       (rec_opcode == OPC_SNAP_ORDER),
      .te_cur            ({TICK_W{1'b0}}),
      .te_f0             ({(TICK_W - PAGE_SHIFT) {1'b0}}),
      .te_f1             ({(TICK_W - SUPER_SHIFT) {1'b0}}),
      .te_f2             ({(TICK_W - HYPER_SHIFT) {1'b0}}),
      .ss_open           (ss_open),
      .ss_bucket_list    (ss_bucket_list),
      .ss_ring_list      (ss_ring_list),
      .ss_date           (ss_date),
      .ss_pool_free      (ss_pool_free),
      .ss_bucket_drained (ss_bucket_drained),
      .ss_overdue_valid  (ss_overdue_valid),
      .ss_overdue_list   (ss_overdue_list),
      .ss_reopen_valid   (ss_reopen_valid),
      .ss_reopen_age     (ss_reopen_age),
      .ss_prev_valid     (ss_prev_valid),
      .ss_prev_list      (ss_prev_list),
      .ss_prev_dated     (ss_prev_dated),
      .ss_prev_age       (ss_prev_age),
      .em_l0_queued      ({L0_SLOTS{1'b0}}),
      .fe_place_code     (rec_code),
      .fe_place_list     (rec_list),
      .fe_place_key      (rec_key),
      .fe_place_class    (rec_class_out),
      .fe_place_marker_ok(marker_ok)
  );

endmodule
