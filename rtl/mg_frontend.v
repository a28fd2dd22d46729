// Book event front end. Every event and framing error gets an index and
// runs through the fixed-latency tick conversion into the skid queue. The
// op register at the queue head is placed again every cycle from the
// current wheel and session state, so an op is current whenever it is
// granted and a rejected event leaves in one cycle without a list slot.
module mg_frontend (
    clk,
    rst_n,
    s_evt_tvalid,
    s_evt_tready,
    s_evt_tdata,
    s_evt_tlast,
    te_now_tick,
    te_edge_ns,
    te_cur,
    te_f0,
    te_f1,
    te_f2,
    ss_open,
    ss_bucket_list,
    ss_ring_list,
    ss_date,
    ss_pool_free,
    ss_bucket_drained,
    ss_overdue_valid,
    ss_overdue_list,
    ss_reopen_valid,
    ss_reopen_age,
    ss_prev_valid,
    ss_prev_list,
    ss_prev_dated,
    ss_prev_age,
    em_l0_queued,
    rg_enable,
    au_init_done,
    au_recovering,
    au_rebuild_ready,
    au_snapshot,
    au_pipe_wait,
    fe_op_valid,
    fe_op_code,
    fe_op_node,
    fe_op_gen,
    fe_op_list,
    fe_op_class,
    fe_op_key,
    fe_op_pair,
    fe_op_amend,
    fe_op_arrived,
    fe_reuse_node,
    em_reuse_hit,
    em_reuse_gen,
    em_reuse_slot,
    fe_reused,
    fe_reused_slot,
    fe_urgent,
    fe_near_full,
    le_fe_grant,
    le_res_valid,
    le_res_src,
    le_res_status,
    fe_snap_begin,
    fe_snap_end,
    fe_log_valid,
    fe_log_code,
    fe_log_opcode,
    fe_log_class,
    fe_log_session,
    fe_log_gen,
    fe_log_handle,
    fe_log_date,
    fe_log_index,
    fe_cnt_event,
    fe_cnt_reject,
    fe_cnt_stale,
    fe_skid_level,
    fe_evt_settled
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

  // Each unit uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // book event stream
  input s_evt_tvalid;
  output s_evt_tready;
  input [EVT_W-1:0] s_evt_tdata;
  input s_evt_tlast;

  // time and wheel state
  input [TICK_W-1:0] te_now_tick;
  // The low six bits of an edge are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  input [TIME_W-1:0] te_edge_ns;
  /* verilator lint_on UNUSEDSIGNAL */
  input [TICK_W-1:0] te_cur;
  input [TICK_W-PAGE_SHIFT-1:0] te_f0;
  input [TICK_W-SUPER_SHIFT-1:0] te_f1;
  input [TICK_W-HYPER_SHIFT-1:0] te_f2;

  // session state
  input [SESSIONS-1:0] ss_open;
  input [SESSIONS*LIST_W-1:0] ss_bucket_list;
  input [DATES*LIST_W-1:0] ss_ring_list;
  input [DATE_W-1:0] ss_date;
  input [POOL_BITS:0] ss_pool_free;
  input [SESSIONS-1:0] ss_bucket_drained;
  input ss_overdue_valid;
  input [LIST_W-1:0] ss_overdue_list;
  input [SESSIONS-1:0] ss_reopen_valid;
  input [SESSIONS*DATE_W-1:0] ss_reopen_age;
  input [SESSIONS-1:0] ss_prev_valid;
  input [SESSIONS*LIST_W-1:0] ss_prev_list;
  input [SESSIONS-1:0] ss_prev_dated;
  input [SESSIONS*DATE_W-1:0] ss_prev_age;

  // level 0 lists waiting on the due queue
  input [L0_SLOTS-1:0] em_l0_queued;

  // control
  input rg_enable;
  input au_init_done;
  input au_recovering;
  input au_rebuild_ready;
  input au_snapshot;
  input au_pipe_wait;

  // list engine
  output fe_op_valid;
  output [LOP_W-1:0] fe_op_code;
  output [NODE_AW-1:0] fe_op_node;
  output [GEN_W-1:0] fe_op_gen;
  output [LIST_W-1:0] fe_op_list;
  output [CLASS_W-1:0] fe_op_class;
  output [KEY_W-1:0] fe_op_key;
  output fe_op_pair;
  output fe_op_amend;
  output [EVT_COUNT_W-1:0] fe_op_arrived;

  // refiled orders waiting for the emitter's UNLINK
  output [NODE_AW-1:0] fe_reuse_node;
  input em_reuse_hit;
  input [GEN_W-1:0] em_reuse_gen;
  input [WIN_BITS-1:0] em_reuse_slot;
  output reg fe_reused;
  output reg [WIN_BITS-1:0] fe_reused_slot;

  output fe_urgent;
  output fe_near_full;
  input le_fe_grant;
  input le_res_valid;
  input [SRC_W-1:0] le_res_src;
  input [RES_W-1:0] le_res_status;

  // snapshot markers
  output fe_snap_begin;
  output fe_snap_end;

  // error log and counters
  output fe_log_valid;
  output [ERR_W-1:0] fe_log_code;
  output [OPC_W-1:0] fe_log_opcode;
  output [CLASS_W-1:0] fe_log_class;
  output [SESS_W-1:0] fe_log_session;
  output [GEN_W-1:0] fe_log_gen;
  output [HANDLE_W-1:0] fe_log_handle;
  output [DATE_W-1:0] fe_log_date;
  output [31:0] fe_log_index;
  output fe_cnt_event;
  output fe_cnt_reject;
  output fe_cnt_stale;
  output [4:0] fe_skid_level;

  // one pulse per TLAST beat, once its event has taken effect
  output fe_evt_settled;

  // TLAST beats are counted modulo 2^SETTLE_W, well above the beats in flight,
  // as the emitter counts them
  localparam SETTLE_W = EVT_COUNT_W;

  // Queued event fields
  localparam E_FRAMING = 0;
  localparam E_OPCODE_BAD = 1;
  localparam E_HANDLE_BAD = 2;
  localparam E_CLASS_BAD = 3;
  localparam E_OPCODE_LSB = 4;
  localparam E_CLASS_LSB = E_OPCODE_LSB + OPC_W;
  localparam E_HANDLE_LSB = E_CLASS_LSB + CLASS_W;
  localparam E_GEN_LSB = E_HANDLE_LSB + HANDLE_W;
  localparam E_SESS_LSB = E_GEN_LSB + GEN_W;
  localparam E_DATE_LSB = E_SESS_LSB + SESS_W;
  localparam E_INDEX_LSB = E_DATE_LSB + DATE_W;
  localparam E_OWN_LAST = E_INDEX_LSB + 32;
  localparam E_ARRIVED_LSB = E_OWN_LAST + 1;
  localparam PAYLOAD_W = E_ARRIVED_LSB + SETTLE_W;
  localparam E_TICK_LSB = PAYLOAD_W;
  localparam E_FAR_POS = E_TICK_LSB + TICK_W;
  localparam E_FAR_NEG = E_FAR_POS + 1;
  localparam QUEUE_W = E_FAR_NEG + 1;

  // Log fields of an event, opcode to index, in entry order
  localparam FIELDS_W = E_OWN_LAST - E_OPCODE_LSB;
  localparam F_OPCODE_LSB = 0;
  localparam F_CLASS_LSB = E_CLASS_LSB - E_OPCODE_LSB;
  localparam F_HANDLE_LSB = E_HANDLE_LSB - E_OPCODE_LSB;
  localparam F_GEN_LSB = E_GEN_LSB - E_OPCODE_LSB;
  localparam F_SESS_LSB = E_SESS_LSB - E_OPCODE_LSB;
  localparam F_DATE_LSB = E_DATE_LSB - E_OPCODE_LSB;
  localparam F_INDEX_LSB = E_INDEX_LSB - E_OPCODE_LSB;
  localparam LOG_W = ERR_W + FIELDS_W;

  localparam BEAT0_W = OPC_W + CLASS_W + HANDLE_W + GEN_W + SESS_W + DATE_W;
  localparam LEVEL_W = 5;
  localparam HELD_W = 6;
  localparam INFLIGHT_DEPTH = 8;
  localparam LOG_DEPTH = 8;
  localparam [HELD_W-1:0] URGENT_LEVEL = SKID_URGENT;
  localparam [HELD_W-1:0] NEAR_FULL_LEVEL = SKID_NEAR_FULL;

  function list_op;
    input [OPC_W-1:0] opcode;
    begin
      list_op = opcode == OPC_INSERT || opcode == OPC_CANCEL || opcode == OPC_FILL ||
        opcode == OPC_AMEND || opcode == OPC_CLOSE || opcode == OPC_ROLL ||
        opcode == OPC_SNAP_ORDER;
    end
  endfunction

  function [LOP_W-1:0] first_op;
    input [OPC_W-1:0] opcode;
    begin
      case (opcode)
        OPC_INSERT, OPC_SNAP_ORDER: first_op = LOP_LINK;
        OPC_CANCEL, OPC_FILL, OPC_AMEND: first_op = LOP_UNLINK;
        OPC_CLOSE: first_op = LOP_CLOSE;
        OPC_ROLL: first_op = LOP_ROLL;
        default: first_op = LOP_NOP;
      endcase
    end
  endfunction

  wire fe_enabled = rg_enable & au_init_done;

  // Reference tick and edge for the conversion
  // Events are converted from cur's edge, because every tick that can be
  // filed lies within H of cur while now_tick can be any distance away after
  // a time step. Before the first enable cur follows now_tick, so the pair is
  // now_tick and its edge. From then on the edge cur * 10^6 is 64 times
  // cur * 15625, which we build bit-serially, LSB first, as the sum of cur
  // shifted by the set bits of 15625 (0, 3, 8, 10, 11, 12 and 13). The source
  // rotates instead of shifting out, so after a round of twice TICK_W cycles
  // it is back in place and becomes the reference tick in the cycle its edge
  // does.
  localparam REF_SHIFT = 6;
  localparam REF_W = TIME_W - REF_SHIFT;
  localparam HISTORY_W = 13;
  localparam ROUND_W = 7;
  localparam [ROUND_W-1:0] SOURCE_BITS = TICK_W;
  localparam [ROUND_W-1:0] PRODUCT_BITS = REF_W;
  localparam [ROUND_W-1:0] ROUND_LAST = 2 * TICK_W - 1;

  reg fe_ref_started;
  reg [ROUND_W-1:0] fe_ref_count;
  reg [TICK_W-1:0] fe_ref_source;
  reg [HISTORY_W-1:0] fe_ref_history;
  reg [2:0] fe_ref_carry;
  reg [REF_W-1:0] fe_ref_product;
  reg [TICK_W-1:0] fe_ref_tick;
  reg [REF_W-1:0] fe_ref_scaled;
  reg [TICK_W-1:0] fe_cur_q;

  // Source bits past TICK_W are zero, and so are the bits before bit 0
  // because the history and carry are cleared at the end of every round.
  wire fe_ref_bit = fe_ref_source[0] & (fe_ref_count < SOURCE_BITS);
  wire fe_ref_restart = ~fe_ref_started | (fe_ref_count == ROUND_LAST);
  wire [3:0] fe_ref_column = {3'd0, fe_ref_bit} + {3'd0, fe_ref_history[2]} +
    {3'd0, fe_ref_history[7]} + {3'd0, fe_ref_history[9]} + {3'd0, fe_ref_history[10]} +
    {3'd0, fe_ref_history[11]} + {3'd0, fe_ref_history[12]} + {1'b0, fe_ref_carry};

  // The start flag follows the tick engine's, which stops cur following
  // now_tick a cycle after the enable.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ref_started <= 1'b0;
      fe_ref_count   <= {ROUND_W{1'b0}};
    end else begin
      fe_ref_started <= fe_ref_started | fe_enabled;
      fe_ref_count   <= fe_ref_restart ? {ROUND_W{1'b0}} : fe_ref_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fe_ref_restart) begin
      fe_ref_source  <= fe_cur_q;
      fe_ref_history <= {HISTORY_W{1'b0}};
      fe_ref_carry   <= 3'd0;
    end else begin
      fe_ref_source  <= {fe_ref_source[0], fe_ref_source[TICK_W-1:1]};
      fe_ref_history <= {fe_ref_history[HISTORY_W-2:0], fe_ref_bit};
      fe_ref_carry   <= fe_ref_column[3:1];
    end
    if (!fe_ref_restart && fe_ref_count < PRODUCT_BITS) begin
      fe_ref_product <= {fe_ref_column[0], fe_ref_product[REF_W-1:1]};
    end
    if (!fe_ref_started) begin
      fe_ref_tick   <= te_now_tick;
      fe_ref_scaled <= te_edge_ns[TIME_W-1:REF_SHIFT];
    end else if (fe_ref_restart) begin
      fe_ref_tick   <= {fe_ref_source[0], fe_ref_source[TICK_W-1:1]};
      fe_ref_scaled <= fe_ref_product;
    end
  end

  wire [TIME_W-1:0] fe_ref_edge = {fe_ref_scaled, {REF_SHIFT{1'b0}}};

  // Ingress, framing and s0 capture
  wire fe_entry_new;
  wire [SETTLE_W-1:0] fe_arrived;
  wire fe_valid_s0;
  wire [3:0] fe_checks_s0;
  wire [BEAT0_W-1:0] fe_beat0_s0;
  wire [31:0] fe_index_s0;
  wire fe_own_last_s0;
  wire [SETTLE_W-1:0] fe_arrived_s0;
  wire [TIME_W-1:0] fe_expiry_s0;
  wire [TICK_W-1:0] fe_now_s0;
  wire [TIME_W-1:0] fe_edge_s0;

  mg_fe_ingress #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS),
      .SETTLE_W (SETTLE_W)
  ) u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_evt_tvalid  (s_evt_tvalid),
      .s_evt_tready  (s_evt_tready),
      .s_evt_tdata   (s_evt_tdata),
      .s_evt_tlast   (s_evt_tlast),
      .au_init_done  (au_init_done),
      .te_now_tick   (fe_ref_tick),
      .te_edge_ns    (fe_ref_edge),
      .fe_entry_new  (fe_entry_new),
      .fe_arrived    (fe_arrived),
      .fe_valid_s0   (fe_valid_s0),
      .fe_checks_s0  (fe_checks_s0),
      .fe_beat0_s0   (fe_beat0_s0),
      .fe_index_s0   (fe_index_s0),
      .fe_own_last_s0(fe_own_last_s0),
      .fe_arrived_s0 (fe_arrived_s0),
      .fe_expiry_s0  (fe_expiry_s0),
      .fe_now_s0     (fe_now_s0),
      .fe_edge_s0    (fe_edge_s0)
  );

  wire [PAYLOAD_W-1:0] fe_payload_s0 = {
    fe_arrived_s0, fe_own_last_s0, fe_index_s0, fe_beat0_s0, fe_checks_s0
  };

  // s1 to s8: tick conversion
  wire fe_conv_valid;
  wire [TICK_W-1:0] fe_conv_tick;
  wire fe_conv_far_pos;
  wire fe_conv_far_neg;
  wire [PAYLOAD_W-1:0] fe_conv_payload;

  mg_tick_convert #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_tick_convert (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_conv_valid_s0  (fe_valid_s0),
      .fe_conv_expiry_s0 (fe_expiry_s0),
      .fe_conv_now_s0    (fe_now_s0),
      .fe_conv_edge_s0   (fe_edge_s0),
      .fe_conv_payload_s0(fe_payload_s0),
      .fe_conv_valid     (fe_conv_valid),
      .fe_conv_tick      (fe_conv_tick),
      .fe_conv_far_pos   (fe_conv_far_pos),
      .fe_conv_far_neg   (fe_conv_far_neg),
      .fe_conv_payload   (fe_conv_payload)
  );

  // Skid queue with the next event in its head register
  wire fe_next_valid;
  wire [QUEUE_W-1:0] fe_next_entry;
  wire fe_next_take;

  mg_skid_queue #(
      .WIDTH  (QUEUE_W),
      .DEPTH  (SKID_DEPTH - 1),
      .LEVEL_W(LEVEL_W)
  ) u_skid_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_push      (fe_conv_valid),
      .fe_push_data ({fe_conv_far_neg, fe_conv_far_pos, fe_conv_tick, fe_conv_payload}),
      .fe_pop       (fe_next_take),
      .fe_head_valid(fe_next_valid),
      .fe_head_data (fe_next_entry)
  );

  // Placement of the op register event and of the next event
  reg fe_r_valid;
  reg [QUEUE_W-1:0] fe_r_entry;

  wire [ERR_W-1:0] fe_r_place_code;
  wire [LIST_W-1:0] fe_r_place_list;
  wire [KEY_W-1:0] fe_r_place_key;
  wire [CLASS_W-1:0] fe_r_place_class;
  wire fe_r_marker_ok;
  wire [ERR_W-1:0] fe_n_place_code;
  wire [LIST_W-1:0] fe_n_place_list;
  wire [KEY_W-1:0] fe_n_place_key;
  wire [CLASS_W-1:0] fe_n_place_class;
  wire fe_n_marker_ok;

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
  ) u_place_current (
      .fe_framing        (fe_r_entry[E_FRAMING]),
      .fe_opcode_bad     (fe_r_entry[E_OPCODE_BAD]),
      .fe_handle_bad     (fe_r_entry[E_HANDLE_BAD]),
      .fe_class_bad      (fe_r_entry[E_CLASS_BAD]),
      .fe_opcode         (fe_r_entry[E_OPCODE_LSB+:OPC_W]),
      .fe_class          (fe_r_entry[E_CLASS_LSB+:CLASS_W]),
      .fe_session        (fe_r_entry[E_SESS_LSB+:SESS_W]),
      .fe_date           (fe_r_entry[E_DATE_LSB+:DATE_W]),
      .fe_tick           (fe_r_entry[E_TICK_LSB+:TICK_W]),
      .fe_far_pos        (fe_r_entry[E_FAR_POS]),
      .fe_far_neg        (fe_r_entry[E_FAR_NEG]),
      .fe_enabled        (fe_enabled),
      .au_recovering     (au_recovering),
      .au_rebuild_ready  (au_rebuild_ready),
      .au_snapshot       (au_snapshot),
      .te_cur            (te_cur),
      .te_f0             (te_f0),
      .te_f1             (te_f1),
      .te_f2             (te_f2),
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
      .em_l0_queued      (em_l0_queued),
      .fe_place_code     (fe_r_place_code),
      .fe_place_list     (fe_r_place_list),
      .fe_place_key      (fe_r_place_key),
      .fe_place_class    (fe_r_place_class),
      .fe_place_marker_ok(fe_r_marker_ok)
  );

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
  ) u_place_next (
      .fe_framing        (fe_next_entry[E_FRAMING]),
      .fe_opcode_bad     (fe_next_entry[E_OPCODE_BAD]),
      .fe_handle_bad     (fe_next_entry[E_HANDLE_BAD]),
      .fe_class_bad      (fe_next_entry[E_CLASS_BAD]),
      .fe_opcode         (fe_next_entry[E_OPCODE_LSB+:OPC_W]),
      .fe_class          (fe_next_entry[E_CLASS_LSB+:CLASS_W]),
      .fe_session        (fe_next_entry[E_SESS_LSB+:SESS_W]),
      .fe_date           (fe_next_entry[E_DATE_LSB+:DATE_W]),
      .fe_tick           (fe_next_entry[E_TICK_LSB+:TICK_W]),
      .fe_far_pos        (fe_next_entry[E_FAR_POS]),
      .fe_far_neg        (fe_next_entry[E_FAR_NEG]),
      .fe_enabled        (fe_enabled),
      .au_recovering     (au_recovering),
      .au_rebuild_ready  (au_rebuild_ready),
      .au_snapshot       (au_snapshot),
      .te_cur            (te_cur),
      .te_f0             (te_f0),
      .te_f1             (te_f1),
      .te_f2             (te_f2),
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
      .em_l0_queued      (em_l0_queued),
      .fe_place_code     (fe_n_place_code),
      .fe_place_list     (fe_n_place_list),
      .fe_place_key      (fe_n_place_key),
      .fe_place_class    (fe_n_place_class),
      .fe_place_marker_ok(fe_n_marker_ok)
  );

  // Op register
  wire fe_log_room;
  wire fe_pend_busy;
  wire [SETTLE_W-1:0] fe_pend_arrived;
  wire fe_log_out_valid;
  wire [LOG_W-1:0] fe_log_out;
  reg fe_r_issue;
  reg fe_r_reject;
  reg fe_r_snap_begin;
  reg fe_r_snap_end;
  reg fe_r_session_op;
  reg [ERR_W-1:0] fe_r_code;
  reg [LOP_W-1:0] fe_op_code_q;
  reg [LIST_W-1:0] fe_op_list_q;
  reg [KEY_W-1:0] fe_op_key_q;
  reg [CLASS_W-1:0] fe_op_class_q;
  reg fe_op_pair_q;
  reg fe_op_amend_q;
  reg fe_op_reuse_q;
  reg fe_op_second_q;
  reg [GEN_W-1:0] fe_op_old_gen_q;
  reg [WIN_BITS-1:0] fe_op_slot_q;

  wire [OPC_W-1:0] fe_r_opcode = fe_r_entry[E_OPCODE_LSB+:OPC_W];
  wire [OPC_W-1:0] fe_n_opcode = fe_next_entry[E_OPCODE_LSB+:OPC_W];
  wire fe_r_ok = fe_r_place_code == ERR_NONE;
  wire fe_n_ok = fe_n_place_code == ERR_NONE;
  wire fe_granted = fe_r_issue & le_fe_grant;
  wire fe_pair_step = fe_granted & fe_op_pair_q;
  wire fe_cur_steady = te_cur == fe_cur_q;
  // A reject decided with a cur that has moved since waits for a new decision.
  wire fe_reject_take = fe_r_reject & fe_cur_steady & fe_log_room;
  wire fe_marker_done = fe_r_snap_begin | fe_r_snap_end;
  wire fe_head_done = fe_granted & ~fe_op_pair_q | fe_reject_take | fe_marker_done;

  // A decision made in the cycle of our own CLOSE, ROLL or snapshot marker
  // would use the state from before it, so it is made again a cycle later.
  wire fe_state_moved = fe_granted & fe_r_session_op | fe_marker_done;
  wire fe_fresh = ~fe_state_moved;

  assign fe_next_take  = fe_next_valid & (~fe_r_valid | fe_head_done);

  // An INSERT whose handle still holds an accepted refiled order, linked
  // until the emitter's UNLINK, goes out as a pair like an AMEND. Its
  // UNLINK half carries the old generation and removes that order if it is
  // still linked, and its LINK half is an ordinary INSERT. The accept comes
  // no later than the INSERT's last beat, so the window has registered it
  // well before the INSERT reaches the queue head.
  assign fe_reuse_node = fe_next_entry[E_HANDLE_LSB+:NODE_AW];
  wire fe_n_reuse = em_reuse_hit & (fe_n_opcode == OPC_INSERT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_r_valid <= 1'b0;
      fe_r_issue <= 1'b0;
      fe_r_reject <= 1'b0;
      fe_r_snap_begin <= 1'b0;
      fe_r_snap_end <= 1'b0;
      fe_r_session_op <= 1'b0;
      fe_r_code <= ERR_NONE;
      fe_op_code_q <= LOP_NOP;
      fe_op_pair_q <= 1'b0;
      fe_op_amend_q <= 1'b0;
      fe_op_reuse_q <= 1'b0;
      fe_op_second_q <= 1'b0;
    end else if (fe_pair_step) begin
      fe_op_code_q   <= LOP_LINK;
      fe_op_pair_q   <= 1'b0;
      fe_op_amend_q  <= ~fe_op_reuse_q;
      fe_op_reuse_q  <= 1'b0;
      fe_op_second_q <= 1'b1;
    end else if (fe_next_take) begin
      fe_r_valid <= 1'b1;
      fe_r_issue <= fe_fresh & fe_n_ok & list_op(fe_n_opcode);
      fe_r_reject <= fe_fresh & ~fe_n_ok;
      fe_r_snap_begin <= fe_fresh & fe_n_marker_ok & fe_n_opcode == OPC_SNAP_BEGIN;
      fe_r_snap_end <= fe_fresh & fe_n_marker_ok & fe_n_opcode == OPC_SNAP_END;
      fe_r_session_op <= fe_n_opcode == OPC_CLOSE || fe_n_opcode == OPC_ROLL;
      fe_r_code <= fe_n_place_code;
      fe_op_code_q <= fe_n_reuse ? LOP_UNLINK : first_op(fe_n_opcode);
      fe_op_pair_q <= fe_n_opcode == OPC_AMEND || fe_n_reuse;
      fe_op_amend_q <= 1'b0;
      fe_op_reuse_q <= fe_n_reuse;
      fe_op_second_q <= 1'b0;
    end else if (fe_head_done | ~fe_r_valid) begin
      fe_r_valid <= 1'b0;
      fe_r_issue <= 1'b0;
      fe_r_reject <= 1'b0;
      fe_r_snap_begin <= 1'b0;
      fe_r_snap_end <= 1'b0;
      fe_op_pair_q <= 1'b0;
      fe_op_amend_q <= 1'b0;
      fe_op_reuse_q <= 1'b0;
      fe_op_second_q <= 1'b0;
    end else begin
      fe_r_issue <= fe_r_ok & list_op(fe_r_opcode);
      fe_r_reject <= ~fe_r_ok;
      fe_r_snap_begin <= fe_r_marker_ok & fe_r_opcode == OPC_SNAP_BEGIN;
      fe_r_snap_end <= fe_r_marker_ok & fe_r_opcode == OPC_SNAP_END;
      fe_r_code <= fe_r_place_code;
    end
  end

  always @(posedge clk) begin
    fe_cur_q <= te_cur;
    if (fe_next_take) begin
      fe_r_entry <= fe_next_entry;
      fe_op_list_q <= fe_n_place_list;
      fe_op_key_q <= fe_n_place_key;
      fe_op_class_q <= fe_n_place_class;
      fe_op_old_gen_q <= em_reuse_gen;
      fe_op_slot_q <= em_reuse_slot;
    end else if (fe_r_valid & ~fe_pair_step & ~fe_head_done) begin
      fe_op_list_q  <= fe_r_place_list;
      fe_op_key_q   <= fe_r_place_key;
      fe_op_class_q <= fe_r_place_class;
    end
  end

  // The window leaves an entry out of its lookup once our UNLINK for it has
  // been granted.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_reused <= 1'b0;
      fe_reused_slot <= {WIN_BITS{1'b0}};
    end else begin
      fe_reused <= fe_granted & fe_op_reuse_q;
      fe_reused_slot <= fe_op_slot_q;
    end
  end

  // Results, counts and the log buffer
  mg_fe_results #(
      .NODE_AW       (NODE_AW),
      .L0_BITS       (L0_BITS),
      .L1_BITS       (L1_BITS),
      .L2_BITS       (L2_BITS),
      .L3_BITS       (L3_BITS),
      .POOL_BITS     (POOL_BITS),
      .SESS_BITS     (SESS_BITS),
      .DATE_BITS     (DATE_BITS),
      .WIN_BITS      (WIN_BITS),
      .FIELDS_W      (FIELDS_W),
      .SETTLE_W      (SETTLE_W),
      .INFLIGHT_DEPTH(INFLIGHT_DEPTH),
      .LOG_DEPTH     (LOG_DEPTH)
  ) u_results (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_granted     (fe_granted),
      .fe_op_pair     (fe_op_pair_q),
      .fe_op_reuse    (fe_op_reuse_q),
      .fe_op_second   (fe_op_second_q),
      .fe_head_fields (fe_r_entry[E_OPCODE_LSB+:FIELDS_W]),
      .fe_head_arrived(fe_r_entry[E_ARRIVED_LSB+:SETTLE_W]),
      .fe_reject_take (fe_reject_take),
      .fe_reject_code (fe_r_code),
      .fe_marker_done (fe_marker_done),
      .le_res_valid   (le_res_valid),
      .le_res_src     (le_res_src),
      .le_res_status  (le_res_status),
      .fe_pend_busy   (fe_pend_busy),
      .fe_pend_arrived(fe_pend_arrived),
      .fe_log_room    (fe_log_room),
      .fe_log_valid   (fe_log_out_valid),
      .fe_log_entry   (fe_log_out),
      .fe_cnt_event   (fe_cnt_event),
      .fe_cnt_stale   (fe_cnt_stale)
  );

  // Occupancy. Events still in conversion count toward the arbiter
  // thresholds, so the queue has room for them when they land.
  reg [HELD_W-1:0] fe_held;
  reg [LEVEL_W-1:0] fe_queue_level;
  reg fe_urgent_q;
  reg fe_near_full_q;

  wire [HELD_W-1:0] fe_held_next = fe_held + {{(HELD_W - 1) {1'b0}}, fe_entry_new} -
    {{(HELD_W - 1) {1'b0}}, fe_head_done};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_held <= {HELD_W{1'b0}};
      fe_queue_level <= {LEVEL_W{1'b0}};
      fe_urgent_q <= 1'b0;
      fe_near_full_q <= 1'b0;
    end else begin
      fe_held <= fe_held_next;
      fe_queue_level <= fe_queue_level + {{(LEVEL_W - 1) {1'b0}}, fe_conv_valid} -
        {{(LEVEL_W - 1) {1'b0}}, fe_head_done};
      fe_urgent_q <= fe_held_next > URGENT_LEVEL;
      fe_near_full_q <= fe_held_next > NEAR_FULL_LEVEL;
    end
  end

  // Settle pulses
  // Every TLAST beat before the oldest event that has not taken effect can
  // settle, and that event carries the count of TLAST beats ahead of it. An
  // event that has left the op register is finished unless its result is
  // pending. While the oldest one is still in conversion we only know the
  // beats up to the last event that left, which delays the beat that ends a
  // framing discard by a few cycles at most.
  reg [SETTLE_W-1:0] fe_settle_limit;
  reg [SETTLE_W-1:0] fe_departed_q;
  reg [SETTLE_W-1:0] fe_settled_q;
  reg fe_settled_pulse;

  wire [SETTLE_W-1:0] fe_settle_gap = fe_settle_limit - fe_settled_q;
  wire fe_settle_step = fe_settle_gap != {SETTLE_W{1'b0}} & ~fe_settle_gap[SETTLE_W-1];
  wire [SETTLE_W-1:0] fe_r_arrived = fe_r_entry[E_ARRIVED_LSB+:SETTLE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_settle_limit <= {SETTLE_W{1'b0}};
      fe_departed_q <= {SETTLE_W{1'b0}};
      fe_settled_q <= {SETTLE_W{1'b0}};
      fe_settled_pulse <= 1'b0;
    end else begin
      if (fe_pend_busy) begin
        fe_settle_limit <= fe_pend_arrived;
      end else if (fe_r_valid) begin
        fe_settle_limit <= fe_r_arrived;
      end else if (fe_next_valid) begin
        fe_settle_limit <= fe_next_entry[E_ARRIVED_LSB+:SETTLE_W];
      end else if (fe_held != {HELD_W{1'b0}}) begin
        fe_settle_limit <= fe_departed_q;
      end else begin
        fe_settle_limit <= fe_arrived;
      end
      if (fe_r_valid & fe_head_done) begin
        fe_departed_q <= fe_r_arrived + {{(SETTLE_W - 1) {1'b0}}, fe_r_entry[E_OWN_LAST]};
      end
      if (fe_settle_step) begin
        fe_settled_q <= fe_settled_q + 1'b1;
      end
      fe_settled_pulse <= fe_settle_step;
    end
  end

  // Outputs
  // A CLOSE or ROLL waits while the rebuild's clear pass waits for an empty
  // list pipeline.
  assign fe_op_valid = fe_r_issue & ~(fe_r_session_op & au_pipe_wait);
  assign fe_op_code = fe_op_code_q;
  assign fe_op_node = fe_r_entry[E_HANDLE_LSB+:NODE_AW];
  assign fe_op_gen = fe_op_reuse_q ? fe_op_old_gen_q : fe_r_entry[E_GEN_LSB+:GEN_W];
  assign fe_op_list = fe_op_list_q;
  assign fe_op_class = fe_op_class_q;
  assign fe_op_key = fe_op_key_q;
  assign fe_op_pair = fe_op_pair_q;
  assign fe_op_amend = fe_op_amend_q;
  assign fe_op_arrived = fe_r_arrived;
  assign fe_urgent = fe_urgent_q;
  assign fe_near_full = fe_near_full_q;
  assign fe_snap_begin = fe_r_snap_begin;
  assign fe_snap_end = fe_r_snap_end;
  assign fe_log_valid = fe_log_out_valid;
  assign fe_log_code = fe_log_out[FIELDS_W+:ERR_W];
  assign fe_log_opcode = fe_log_out[F_OPCODE_LSB+:OPC_W];
  assign fe_log_class = fe_log_out[F_CLASS_LSB+:CLASS_W];
  assign fe_log_session = fe_log_out[F_SESS_LSB+:SESS_W];
  assign fe_log_gen = fe_log_out[F_GEN_LSB+:GEN_W];
  assign fe_log_handle = fe_log_out[F_HANDLE_LSB+:HANDLE_W];
  assign fe_log_date = fe_log_out[F_DATE_LSB+:DATE_W];
  assign fe_log_index = fe_log_out[F_INDEX_LSB+:32];
  assign fe_cnt_reject = fe_log_out_valid;
  assign fe_skid_level = fe_queue_level;
  assign fe_evt_settled = fe_settled_pulse;

endmodule
