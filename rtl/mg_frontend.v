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
    ss_reopen_date,
    ss_prev_valid,
    ss_prev_list,
    ss_prev_dated,
    ss_prev_date,
    em_l0_queued,
    rg_enable,
    au_init_done,
    au_recovering,
    au_rebuild_ready,
    au_snapshot,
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
  input [TIME_W-1:0] te_edge_ns;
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
  input [SESSIONS*DATE_W-1:0] ss_reopen_date;
  input [SESSIONS-1:0] ss_prev_valid;
  input [SESSIONS*LIST_W-1:0] ss_prev_list;
  input [SESSIONS-1:0] ss_prev_dated;
  input [SESSIONS*DATE_W-1:0] ss_prev_date;

  // level 0 lists waiting on the due queue
  input [L0_SLOTS-1:0] em_l0_queued;

  // control
  input rg_enable;
  input au_init_done;
  input au_recovering;
  input au_rebuild_ready;
  input au_snapshot;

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

  // Framing states
  localparam [1:0] FRAME_BEAT0 = 2'd0;
  localparam [1:0] FRAME_BEAT1 = 2'd1;
  localparam [1:0] FRAME_DISCARD = 2'd2;

  // TLAST beats are counted modulo 2^SETTLE_W, well above the beats in flight
  localparam SETTLE_W = 8;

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

  // Issued op kinds, for counting results
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_PLAIN = 2'd0;
  localparam [KIND_W-1:0] KIND_AMEND_FIRST = 2'd1;
  localparam [KIND_W-1:0] KIND_AMEND_SECOND = 2'd2;
  localparam PEND_W = KIND_W + SETTLE_W + FIELDS_W;

  localparam BEAT0_W = OPC_W + CLASS_W + HANDLE_W + GEN_W + SESS_W + DATE_W;
  localparam [31:0] HANDLE_LIMIT = 1 << NODE_AW;
  localparam LEVEL_W = 5;
  localparam HELD_W = 6;
  localparam INFLIGHT_DEPTH = 8;
  localparam INFLIGHT_AW = 3;
  localparam LOG_DEPTH = 8;
  localparam LOG_AW = 3;
  localparam [LOG_AW:0] LOG_ROOM_LIMIT = LOG_DEPTH - 2;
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

  // Input register
  // Every beat goes into flops before framing looks at it, because the
  // stream ports carry a large external delay.
  reg fe_ready_q;
  reg fe_in_valid_q;
  reg fe_in_last_q;
  reg [EVT_W-1:0] fe_in_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ready_q <= 1'b0;
      fe_in_valid_q <= 1'b0;
    end else begin
      fe_ready_q <= fe_ready_q | au_init_done;
      fe_in_valid_q <= s_evt_tvalid & fe_ready_q;
    end
  end

  always @(posedge clk) begin
    if (s_evt_tvalid) begin
      fe_in_last_q <= s_evt_tlast;
      fe_in_data_q <= s_evt_tdata;
    end
  end

  // Framing
  reg [1:0] fe_frame_state;
  reg [BEAT0_W-1:0] fe_beat0_q;
  reg [31:0] fe_index_q;
  reg [SETTLE_W-1:0] fe_arrived_q;

  wire fe_beat = fe_in_valid_q;
  wire fe_at_beat0 = fe_frame_state == FRAME_BEAT0;
  wire fe_at_beat1 = fe_frame_state == FRAME_BEAT1;
  wire fe_entry_new = fe_beat & (fe_at_beat0 & fe_in_last_q | fe_at_beat1);
  wire fe_arrival = fe_beat & fe_in_last_q;
  // Valid only with fe_entry_new, where it marks a lone beat 0 or a beat 1
  // without TLAST.
  wire fe_framing = fe_at_beat0 | ~fe_in_last_q;
  wire [BEAT0_W-1:0] fe_beat0_fields = {
    fe_in_data_q[B0_DATE_LSB+:DATE_W],
    fe_in_data_q[B0_SESS_LSB+:SESS_W],
    fe_in_data_q[B0_GEN_LSB+:GEN_W],
    fe_in_data_q[B0_HANDLE_LSB+:HANDLE_W],
    fe_in_data_q[B0_CLASS_LSB+:CLASS_W],
    fe_in_data_q[B0_OPC_LSB+:OPC_W]
  };
  wire [BEAT0_W-1:0] fe_beat0 = fe_at_beat0 ? fe_beat0_fields : fe_beat0_q;
  wire [OPC_W-1:0] fe_beat0_opcode = fe_beat0[0+:OPC_W];
  wire [CLASS_W-1:0] fe_beat0_class = fe_beat0[OPC_W+:CLASS_W];
  wire [HANDLE_W-1:0] fe_beat0_handle = fe_beat0[OPC_W+CLASS_W+:HANDLE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_frame_state <= FRAME_BEAT0;
      fe_index_q <= 32'd0;
      fe_arrived_q <= {SETTLE_W{1'b0}};
    end else begin
      if (fe_arrival) begin
        fe_arrived_q <= fe_arrived_q + 1'b1;
      end
      if (fe_entry_new) begin
        fe_index_q <= fe_index_q + 32'd1;
      end
      if (fe_beat) begin
        case (fe_frame_state)
          FRAME_BEAT0: fe_frame_state <= fe_in_last_q ? FRAME_BEAT0 : FRAME_BEAT1;
          FRAME_BEAT1: fe_frame_state <= fe_in_last_q ? FRAME_BEAT0 : FRAME_DISCARD;
          default: fe_frame_state <= fe_in_last_q ? FRAME_BEAT0 : FRAME_DISCARD;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (fe_beat & fe_at_beat0) begin
      fe_beat0_q <= fe_beat0_fields;
    end
  end

  // s0: event capture and static checks
  reg fe_valid_s0;
  reg [PAYLOAD_W-1:0] fe_payload_s0;
  reg [TIME_W-1:0] fe_expiry_s0;
  reg [TICK_W-1:0] fe_now_s0;
  reg [TIME_W-1:0] fe_edge_s0;

  wire fe_opcode_bad = fe_beat0_opcode == 4'd0 || fe_beat0_opcode > OPC_SNAP_END;
  wire fe_handle_bad = {16'd0, fe_beat0_handle} >= HANDLE_LIMIT;
  wire fe_class_bad = fe_beat0_class == 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s0 <= 1'b0;
    end else begin
      fe_valid_s0 <= fe_entry_new;
    end
  end

  always @(posedge clk) begin
    if (fe_entry_new) begin
      fe_payload_s0 <= {
        fe_arrived_q,
        fe_in_last_q,
        fe_index_q,
        fe_beat0,
        fe_class_bad,
        fe_handle_bad,
        fe_opcode_bad,
        fe_framing
      };
      fe_expiry_s0 <= fe_in_data_q;
      fe_now_s0 <= te_now_tick;
      fe_edge_s0 <= te_edge_ns;
    end
  end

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

  wire fe_enabled = rg_enable & au_init_done;
  wire [ERR_W-1:0] fe_r_place_code;
  wire [LIST_W-1:0] fe_r_place_list;
  wire [KEY_W-1:0] fe_r_place_key;
  wire [CLASS_W-1:0] fe_r_place_class;
  wire [ERR_W-1:0] fe_n_place_code;
  wire [LIST_W-1:0] fe_n_place_list;
  wire [KEY_W-1:0] fe_n_place_key;
  wire [CLASS_W-1:0] fe_n_place_class;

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
      .fe_framing          (fe_r_entry[E_FRAMING]),
      .fe_opcode_bad       (fe_r_entry[E_OPCODE_BAD]),
      .fe_handle_bad       (fe_r_entry[E_HANDLE_BAD]),
      .fe_class_bad        (fe_r_entry[E_CLASS_BAD]),
      .fe_opcode           (fe_r_entry[E_OPCODE_LSB+:OPC_W]),
      .fe_class            (fe_r_entry[E_CLASS_LSB+:CLASS_W]),
      .fe_session          (fe_r_entry[E_SESS_LSB+:SESS_W]),
      .fe_date             (fe_r_entry[E_DATE_LSB+:DATE_W]),
      .fe_tick             (fe_r_entry[E_TICK_LSB+:TICK_W]),
      .fe_far_pos          (fe_r_entry[E_FAR_POS]),
      .fe_far_neg          (fe_r_entry[E_FAR_NEG]),
      .fe_enabled          (fe_enabled),
      .au_recovering       (au_recovering),
      .au_rebuild_ready    (au_rebuild_ready),
      .au_snapshot         (au_snapshot),
      .te_cur              (te_cur),
      .te_f0               (te_f0),
      .te_f1               (te_f1),
      .te_f2               (te_f2),
      .ss_open             (ss_open),
      .ss_bucket_list      (ss_bucket_list),
      .ss_ring_list        (ss_ring_list),
      .ss_date             (ss_date),
      .ss_pool_free        (ss_pool_free),
      .ss_bucket_drained   (ss_bucket_drained),
      .ss_overdue_valid    (ss_overdue_valid),
      .ss_overdue_list     (ss_overdue_list),
      .ss_reopen_valid     (ss_reopen_valid),
      .ss_reopen_date      (ss_reopen_date),
      .ss_prev_valid       (ss_prev_valid),
      .ss_prev_list        (ss_prev_list),
      .ss_prev_dated       (ss_prev_dated),
      .ss_prev_date        (ss_prev_date),
      .em_l0_queued        (em_l0_queued),
      .fe_place_code       (fe_r_place_code),
      .fe_place_list       (fe_r_place_list),
      .fe_place_key        (fe_r_place_key),
      .fe_place_class      (fe_r_place_class)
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
      .fe_framing          (fe_next_entry[E_FRAMING]),
      .fe_opcode_bad       (fe_next_entry[E_OPCODE_BAD]),
      .fe_handle_bad       (fe_next_entry[E_HANDLE_BAD]),
      .fe_class_bad        (fe_next_entry[E_CLASS_BAD]),
      .fe_opcode           (fe_next_entry[E_OPCODE_LSB+:OPC_W]),
      .fe_class            (fe_next_entry[E_CLASS_LSB+:CLASS_W]),
      .fe_session          (fe_next_entry[E_SESS_LSB+:SESS_W]),
      .fe_date             (fe_next_entry[E_DATE_LSB+:DATE_W]),
      .fe_tick             (fe_next_entry[E_TICK_LSB+:TICK_W]),
      .fe_far_pos          (fe_next_entry[E_FAR_POS]),
      .fe_far_neg          (fe_next_entry[E_FAR_NEG]),
      .fe_enabled          (fe_enabled),
      .au_recovering       (au_recovering),
      .au_rebuild_ready    (au_rebuild_ready),
      .au_snapshot         (au_snapshot),
      .te_cur              (te_cur),
      .te_f0               (te_f0),
      .te_f1               (te_f1),
      .te_f2               (te_f2),
      .ss_open             (ss_open),
      .ss_bucket_list      (ss_bucket_list),
      .ss_ring_list        (ss_ring_list),
      .ss_date             (ss_date),
      .ss_pool_free        (ss_pool_free),
      .ss_bucket_drained   (ss_bucket_drained),
      .ss_overdue_valid    (ss_overdue_valid),
      .ss_overdue_list     (ss_overdue_list),
      .ss_reopen_valid     (ss_reopen_valid),
      .ss_reopen_date      (ss_reopen_date),
      .ss_prev_valid       (ss_prev_valid),
      .ss_prev_list        (ss_prev_list),
      .ss_prev_dated       (ss_prev_dated),
      .ss_prev_date        (ss_prev_date),
      .em_l0_queued        (em_l0_queued),
      .fe_place_code       (fe_n_place_code),
      .fe_place_list       (fe_n_place_list),
      .fe_place_key        (fe_n_place_key),
      .fe_place_class      (fe_n_place_class)
  );

  // Op register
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
  reg [TICK_W-1:0] fe_cur_q;
  reg [LOG_AW:0] fe_log_count;

  wire [OPC_W-1:0] fe_r_opcode = fe_r_entry[E_OPCODE_LSB+:OPC_W];
  wire [OPC_W-1:0] fe_n_opcode = fe_next_entry[E_OPCODE_LSB+:OPC_W];
  wire fe_r_ok = fe_r_place_code == ERR_NONE;
  wire fe_n_ok = fe_n_place_code == ERR_NONE;
  wire fe_granted = fe_r_issue & le_fe_grant;
  wire fe_amend_step = fe_granted & fe_op_pair_q;
  wire fe_link_wait = fe_r_issue & fe_op_amend_q & ~le_fe_grant;
  wire fe_cur_steady = te_cur == fe_cur_q;
  wire fe_log_room = fe_log_count <= LOG_ROOM_LIMIT;
  // A reject decided with a cur that has moved since waits for a new decision.
  wire fe_reject_take = fe_r_reject & fe_cur_steady & fe_log_room;
  wire fe_marker_done = fe_r_snap_begin | fe_r_snap_end;
  wire fe_head_done = fe_granted & ~fe_op_pair_q | fe_reject_take | fe_marker_done;

  // A decision made in the cycle of our own CLOSE, ROLL or snapshot marker
  // would use the state from before it, so it is made again a cycle later.
  wire fe_state_moved = fe_granted & fe_r_session_op | fe_marker_done;
  wire fe_fresh = ~fe_state_moved;

  assign fe_next_take = fe_next_valid & (~fe_r_valid | fe_head_done);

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
    end else if (fe_amend_step) begin
      fe_op_code_q  <= LOP_LINK;
      fe_op_pair_q  <= 1'b0;
      fe_op_amend_q <= 1'b1;
    end else if (fe_link_wait) begin
      fe_r_issue <= 1'b1;
    end else if (fe_next_take) begin
      fe_r_valid <= 1'b1;
      fe_r_issue <= fe_fresh & fe_n_ok & list_op(fe_n_opcode);
      fe_r_reject <= fe_fresh & ~fe_n_ok;
      fe_r_snap_begin <= fe_fresh & fe_n_ok & fe_n_opcode == OPC_SNAP_BEGIN;
      fe_r_snap_end <= fe_fresh & fe_n_ok & fe_n_opcode == OPC_SNAP_END;
      fe_r_session_op <= fe_n_opcode == OPC_CLOSE || fe_n_opcode == OPC_ROLL;
      fe_r_code <= fe_n_place_code;
      fe_op_code_q <= first_op(fe_n_opcode);
      fe_op_pair_q <= fe_n_opcode == OPC_AMEND;
      fe_op_amend_q <= 1'b0;
    end else if (fe_head_done | ~fe_r_valid) begin
      fe_r_valid <= 1'b0;
      fe_r_issue <= 1'b0;
      fe_r_reject <= 1'b0;
      fe_r_snap_begin <= 1'b0;
      fe_r_snap_end <= 1'b0;
      fe_op_pair_q <= 1'b0;
      fe_op_amend_q <= 1'b0;
    end else begin
      fe_r_issue <= fe_r_ok & list_op(fe_r_opcode);
      fe_r_reject <= ~fe_r_ok;
      fe_r_snap_begin <= fe_r_ok & fe_r_opcode == OPC_SNAP_BEGIN;
      fe_r_snap_end <= fe_r_ok & fe_r_opcode == OPC_SNAP_END;
      fe_r_code <= fe_r_place_code;
    end
  end

  always @(posedge clk) begin
    fe_cur_q <= te_cur;
    if (fe_next_take) begin
      fe_r_entry   <= fe_next_entry;
      fe_op_list_q <= fe_n_place_list;
      fe_op_key_q <= fe_n_place_key;
      fe_op_class_q <= fe_n_place_class;
    end else if (fe_r_valid & ~fe_amend_step & ~fe_link_wait & ~fe_head_done) begin
      fe_op_list_q <= fe_r_place_list;
      fe_op_key_q <= fe_r_place_key;
      fe_op_class_q <= fe_r_place_class;
    end
  end

  // Issued ops waiting for their results
  reg [PEND_W-1:0] fe_pend_mem[0:INFLIGHT_DEPTH-1];
  reg [INFLIGHT_AW-1:0] fe_pend_wr_ptr;
  reg [INFLIGHT_AW-1:0] fe_pend_rd_ptr;
  reg [INFLIGHT_AW:0] fe_pend_count;
  reg fe_amend_ok_q;

  wire [KIND_W-1:0] fe_issue_kind = fe_op_pair_q ? KIND_AMEND_FIRST :
    fe_op_amend_q ? KIND_AMEND_SECOND : KIND_PLAIN;
  wire fe_res_mine = le_res_valid & le_res_src == SRC_FE;
  wire [PEND_W-1:0] fe_pend_head = fe_pend_mem[fe_pend_rd_ptr];
  wire [KIND_W-1:0] fe_res_kind = fe_pend_head[FIELDS_W+SETTLE_W+:KIND_W];
  wire fe_res_counts = fe_res_mine & (fe_res_kind == KIND_PLAIN ||
    fe_res_kind == KIND_AMEND_FIRST && le_res_status != RES_OK ||
    fe_res_kind == KIND_AMEND_SECOND && fe_amend_ok_q);
  wire fe_res_event = fe_res_counts & le_res_status == RES_OK;
  wire fe_res_stale = fe_res_counts & le_res_status == RES_STALE;
  wire fe_res_reject = fe_res_counts & le_res_status != RES_OK & le_res_status != RES_STALE &
    le_res_status != RES_SKIP;
  wire [ERR_W-1:0] fe_res_code = le_res_status == RES_LIVE ? ERR_HANDLE_LIVE : ERR_RECOVERING;

  always @(posedge clk) begin
    if (fe_granted) begin
      fe_pend_mem[fe_pend_wr_ptr] <= {
        fe_issue_kind, fe_r_entry[E_ARRIVED_LSB+:SETTLE_W], fe_r_entry[E_OPCODE_LSB+:FIELDS_W]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_pend_wr_ptr <= {INFLIGHT_AW{1'b0}};
      fe_pend_rd_ptr <= {INFLIGHT_AW{1'b0}};
      fe_pend_count  <= {(INFLIGHT_AW + 1) {1'b0}};
      fe_amend_ok_q  <= 1'b0;
    end else begin
      if (fe_granted) begin
        fe_pend_wr_ptr <= fe_pend_wr_ptr + 1'b1;
      end
      if (fe_res_mine) begin
        fe_pend_rd_ptr <= fe_pend_rd_ptr + 1'b1;
      end
      fe_pend_count <= fe_pend_count + {{INFLIGHT_AW{1'b0}}, fe_granted} -
        {{INFLIGHT_AW{1'b0}}, fe_res_mine};
      if (fe_res_mine & fe_res_kind == KIND_AMEND_FIRST) begin
        fe_amend_ok_q <= le_res_status == RES_OK;
      end
    end
  end

  // Event and stale counts. A snapshot marker has no result, so its count
  // waits for a cycle without one.
  reg [1:0] fe_marker_count;
  reg fe_cnt_event_q;
  reg fe_cnt_stale_q;

  wire fe_marker_emit = fe_marker_count != 2'd0 & ~fe_res_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_marker_count <= 2'd0;
      fe_cnt_event_q  <= 1'b0;
      fe_cnt_stale_q  <= 1'b0;
    end else begin
      fe_marker_count <= fe_marker_count + {1'b0, fe_marker_done} - {1'b0, fe_marker_emit};
      fe_cnt_event_q  <= fe_res_event | fe_marker_emit;
      fe_cnt_stale_q  <= fe_res_stale;
    end
  end

  // Log buffer. A result reject belongs to an older event than a head
  // reject in the same cycle, so it is written first.
  reg [LOG_W-1:0] fe_log_mem[0:LOG_DEPTH-1];
  reg [LOG_AW-1:0] fe_log_wr_ptr;
  reg [LOG_AW-1:0] fe_log_rd_ptr;
  reg fe_log_valid_q;
  reg [LOG_W-1:0] fe_log_q;

  wire [LOG_W-1:0] fe_res_log = {fe_res_code, fe_pend_head[FIELDS_W-1:0]};
  wire [LOG_W-1:0] fe_head_log = {fe_r_code, fe_r_entry[E_OPCODE_LSB+:FIELDS_W]};
  wire [LOG_AW-1:0] fe_log_wr_next = fe_log_wr_ptr + 1'b1;
  wire fe_log_pop = fe_log_count != {(LOG_AW + 1) {1'b0}};

  always @(posedge clk) begin
    if (fe_res_reject) begin
      fe_log_mem[fe_log_wr_ptr] <= fe_res_log;
    end
    if (fe_reject_take) begin
      fe_log_mem[fe_res_reject?fe_log_wr_next : fe_log_wr_ptr] <= fe_head_log;
    end
    if (fe_log_pop) begin
      fe_log_q <= fe_log_mem[fe_log_rd_ptr];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_log_wr_ptr  <= {LOG_AW{1'b0}};
      fe_log_rd_ptr  <= {LOG_AW{1'b0}};
      fe_log_count   <= {(LOG_AW + 1) {1'b0}};
      fe_log_valid_q <= 1'b0;
    end else begin
      fe_log_wr_ptr <= fe_log_wr_ptr + {{(LOG_AW - 1) {1'b0}}, fe_res_reject} +
        {{(LOG_AW - 1) {1'b0}}, fe_reject_take};
      if (fe_log_pop) begin
        fe_log_rd_ptr <= fe_log_rd_ptr + 1'b1;
      end
      fe_log_count <= fe_log_count + {{LOG_AW{1'b0}}, fe_res_reject} +
        {{LOG_AW{1'b0}}, fe_reject_take} - {{LOG_AW{1'b0}}, fe_log_pop};
      fe_log_valid_q <= fe_log_pop;
    end
  end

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
      if (fe_pend_count != {(INFLIGHT_AW + 1) {1'b0}}) begin
        fe_settle_limit <= fe_pend_head[FIELDS_W+:SETTLE_W];
      end else if (fe_r_valid) begin
        fe_settle_limit <= fe_r_arrived;
      end else if (fe_next_valid) begin
        fe_settle_limit <= fe_next_entry[E_ARRIVED_LSB+:SETTLE_W];
      end else if (fe_held != {HELD_W{1'b0}}) begin
        fe_settle_limit <= fe_departed_q;
      end else begin
        fe_settle_limit <= fe_arrived_q;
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
  assign s_evt_tready = fe_ready_q;
  assign fe_op_valid = fe_r_issue;
  assign fe_op_code = fe_op_code_q;
  assign fe_op_node = fe_r_entry[E_HANDLE_LSB+:NODE_AW];
  assign fe_op_gen = fe_r_entry[E_GEN_LSB+:GEN_W];
  assign fe_op_list = fe_op_list_q;
  assign fe_op_class = fe_op_class_q;
  assign fe_op_key = fe_op_key_q;
  assign fe_op_pair = fe_op_pair_q;
  assign fe_op_amend = fe_op_amend_q;
  assign fe_urgent = fe_urgent_q;
  assign fe_near_full = fe_near_full_q;
  assign fe_snap_begin = fe_r_snap_begin;
  assign fe_snap_end = fe_r_snap_end;
  assign fe_log_valid = fe_log_valid_q;
  assign fe_log_code = fe_log_q[FIELDS_W+:ERR_W];
  assign fe_log_opcode = fe_log_q[F_OPCODE_LSB+:OPC_W];
  assign fe_log_class = fe_log_q[F_CLASS_LSB+:CLASS_W];
  assign fe_log_session = fe_log_q[F_SESS_LSB+:SESS_W];
  assign fe_log_gen = fe_log_q[F_GEN_LSB+:GEN_W];
  assign fe_log_handle = fe_log_q[F_HANDLE_LSB+:HANDLE_W];
  assign fe_log_date = fe_log_q[F_DATE_LSB+:DATE_W];
  assign fe_log_index = fe_log_q[F_INDEX_LSB+:32];
  assign fe_cnt_event = fe_cnt_event_q;
  assign fe_cnt_reject = fe_log_valid_q;
  assign fe_cnt_stale = fe_cnt_stale_q;
  assign fe_skid_level = fe_queue_level;
  assign fe_evt_settled = fe_settled_pulse;

endmodule
