// Validation and placement of one queued event against the current state.
// The front end runs two copies each cycle, one for the event in its op
// register and one for the event behind it. The result is the first error
// code in specification order, or ERR_NONE with the list and key of the op.
// A snapshot record is filed where its order was, and a due record that fits
// no waiting list goes to the overdue list.
module mg_fe_place (
    fe_framing,
    fe_opcode_bad,
    fe_handle_bad,
    fe_class_bad,
    fe_opcode,
    fe_class,
    fe_session,
    fe_date,
    fe_tick,
    fe_far_pos,
    fe_far_neg,
    fe_enabled,
    au_recovering,
    au_rebuild_ready,
    au_snapshot,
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
    fe_place_code,
    fe_place_list,
    fe_place_key,
    fe_place_class,
    fe_place_marker_ok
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

  localparam CLOSED_W = POOL_BITS + 1;
  localparam [LIST_W-1:0] LEVEL0_BASE = LIST_L0_BASE;
  localparam [LIST_W-1:0] LEVEL1_BASE = LIST_L1_BASE;
  localparam [LIST_W-1:0] LEVEL2_BASE = LIST_L2_BASE;
  localparam [LIST_W-1:0] LEVEL3_BASE = LIST_L3_BASE;
  localparam [DATE_W-1:0] RING_DATES = DATES;
  localparam [TICK_W-1:0] HORIZON = 1 << WHEEL_BITS;

  // event
  input fe_framing;
  input fe_opcode_bad;
  input fe_handle_bad;
  input fe_class_bad;
  input [OPC_W-1:0] fe_opcode;
  input [CLASS_W-1:0] fe_class;
  input [SESS_W-1:0] fe_session;
  input [DATE_W-1:0] fe_date;
  input [TICK_W-1:0] fe_tick;
  input fe_far_pos;
  input fe_far_neg;

  // state
  input fe_enabled;
  input au_recovering;
  input au_rebuild_ready;
  input au_snapshot;
  input [TICK_W-1:0] te_cur;
  input [TICK_W-PAGE_SHIFT-1:0] te_f0;
  input [TICK_W-SUPER_SHIFT-1:0] te_f1;
  input [TICK_W-HYPER_SHIFT-1:0] te_f2;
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
  input [L0_SLOTS-1:0] em_l0_queued;

  // result
  output reg [ERR_W-1:0] fe_place_code;
  output reg [LIST_W-1:0] fe_place_list;
  output reg [KEY_W-1:0] fe_place_key;
  output reg [CLASS_W-1:0] fe_place_class;
  output fe_place_marker_ok;

  function [CLOSED_W-1:0] count_closed;
    input [SESSIONS-1:0] open;
    integer bucket;
    begin
      count_closed = {CLOSED_W{1'b0}};
      for (bucket = 0; bucket < SESSIONS; bucket = bucket + 1) begin
        count_closed = count_closed + {{(CLOSED_W - 1) {1'b0}}, ~open[bucket]};
      end
    end
  endfunction

  // opcode groups
  wire fe_is_order = fe_opcode == OPC_INSERT || fe_opcode == OPC_AMEND ||
    fe_opcode == OPC_SNAP_ORDER;
  wire fe_uses_handle = fe_is_order || fe_opcode == OPC_CANCEL || fe_opcode == OPC_FILL;
  // CLOSE and ROLL change only state that a rebuild keeps, so they still take
  // effect in FAULT.
  wire fe_live_event = fe_uses_handle && fe_opcode != OPC_SNAP_ORDER;
  wire fe_snap_misplaced = fe_opcode == OPC_SNAP_BEGIN && !au_rebuild_ready ||
    (fe_opcode == OPC_SNAP_ORDER || fe_opcode == OPC_SNAP_END) && !au_snapshot;

  wire fe_snap_order = fe_opcode == OPC_SNAP_ORDER;
  wire fe_close = fe_opcode == OPC_CLOSE;
  wire fe_timed = fe_is_order && fe_class == CLASS_TIME || fe_close;

  // wheel
  wire [TICK_W-1:0] fe_ahead = fe_tick - te_cur;
  wire fe_elapsed = fe_far_neg || !fe_far_pos && fe_tick <= te_cur;
  wire fe_past_horizon = fe_far_pos || fe_ahead >= HORIZON;
  wire fe_in_level0 = fe_tick[TICK_W-1:PAGE_SHIFT] <= te_f0;
  wire fe_in_level1 = fe_tick[TICK_W-1:SUPER_SHIFT] <= te_f1;
  wire fe_in_level2 = fe_tick[TICK_W-1:HYPER_SHIFT] <= te_f2;
  wire [LIST_W-1:0] fe_level0_list = LEVEL0_BASE +
    {{(LIST_W - L0_BITS) {1'b0}}, fe_tick[PAGE_SHIFT-1:0]};
  wire [LIST_W-1:0] fe_level1_list = LEVEL1_BASE +
    {{(LIST_W - L1_BITS) {1'b0}}, fe_tick[SUPER_SHIFT-1:PAGE_SHIFT]};
  wire [LIST_W-1:0] fe_level2_list = LEVEL2_BASE +
    {{(LIST_W - L2_BITS) {1'b0}}, fe_tick[HYPER_SHIFT-1:SUPER_SHIFT]};
  wire [LIST_W-1:0] fe_level3_list = LEVEL3_BASE +
    {{(LIST_W - L3_BITS) {1'b0}}, fe_tick[WHEEL_BITS-1:HYPER_SHIFT]};
  wire [LIST_W-1:0] fe_wheel_list = fe_in_level0 ? fe_level0_list :
    fe_in_level1 ? fe_level1_list : fe_in_level2 ? fe_level2_list : fe_level3_list;

  // sessions and dates
  wire [SESS_BITS-1:0] fe_bucket = fe_session[SESS_BITS-1:0];
  wire [DATE_BITS-1:0] fe_ring_slot = fe_date[DATE_BITS-1:0];
  wire [LIST_W-1:0] fe_bucket_list = ss_bucket_list[fe_bucket*LIST_W+:LIST_W];
  wire [LIST_W-1:0] fe_ring_list = ss_ring_list[fe_ring_slot*LIST_W+:LIST_W];
  wire fe_bucket_open = ss_open[fe_bucket];
  wire [DATE_W-1:0] fe_date_ahead = fe_date - ss_date;
  wire fe_date_in_ring = fe_date_ahead != 0 && fe_date_ahead <= RING_DATES;
  wire [CLOSED_W-1:0] fe_closed = count_closed(ss_open);
  wire fe_pool_short = ss_pool_free < fe_closed;

  // snapshot records that were due
  // A due TIME record rejoins its level 0 list only while that list waits on
  // the due queue and belongs to cur's page, because a slot of an older page
  // on the queue would be a later tick.
  wire fe_same_page = fe_tick[TICK_W-1:PAGE_SHIFT] == te_cur[TICK_W-1:PAGE_SHIFT];
  wire fe_slot_waiting = em_l0_queued[fe_tick[PAGE_SHIFT-1:0]];
  wire fe_due_time = fe_class == CLASS_TIME && fe_elapsed;
  wire fe_rejoin_slot = fe_due_time && !fe_far_neg && fe_same_page && fe_slot_waiting;

  // snapshot records filed by bucket and date
  // A DAY record and a GTD record for a date at or before D name the bucket
  // that held the order and the date it was filed from. Dates count back
  // from D modulo 2^16, and up to 2^15 back they are at or before D. A record
  // from the bucket's last reopening on joins its current list, an older one
  // the previous list while that waits, and the rest go overdue.
  wire fe_rolled = |ss_reopen_valid;
  wire fe_date_past = fe_date_ahead == 0 || fe_date_ahead[DATE_W-1];
  wire fe_day_record = fe_snap_order && fe_class == CLASS_DAY;
  wire fe_gtd_past = fe_snap_order && fe_class == CLASS_GTD && !fe_date_in_ring && fe_date_past &&
    fe_rolled;
  wire fe_by_bucket = fe_day_record || fe_gtd_past;
  wire [DATE_W-1:0] fe_date_back = ss_date - fe_date;
  wire [SESSIONS-1:0] fe_since_reopen;
  wire [SESSIONS-1:0] fe_since_prev;

  // Every bucket compares before the bucket is selected, which keeps the
  // session field off the wide age muxes.
  genvar bucket;
  generate
    for (bucket = 0; bucket < SESSIONS; bucket = bucket + 1) begin : g_since
      assign fe_since_reopen[bucket] = fe_date_back <= ss_reopen_age[bucket*DATE_W+:DATE_W];
      assign fe_since_prev[bucket]   = fe_date_back <= ss_prev_age[bucket*DATE_W+:DATE_W];
    end
  endgenerate

  wire fe_in_current = !ss_reopen_valid[fe_bucket] || fe_since_reopen[fe_bucket];
  wire fe_in_previous = ss_prev_valid[fe_bucket] &&
    (!ss_prev_dated[fe_bucket] || fe_since_prev[fe_bucket]);
  wire fe_current_gone = !fe_bucket_open && ss_bucket_drained[fe_bucket];
  wire fe_bucket_lost = fe_in_current ? fe_current_gone : !fe_in_previous;
  wire [LIST_W-1:0] fe_record_list = fe_in_current ? fe_bucket_list :
    ss_prev_list[fe_bucket*LIST_W+:LIST_W];

  wire fe_to_overdue = fe_snap_order && fe_due_time && !fe_rejoin_slot ||
    fe_by_bucket && fe_bucket_lost;

  // first matching error
  always @* begin
    if (fe_framing) begin
      fe_place_code = ERR_FRAMING;
    end else if (!fe_enabled) begin
      fe_place_code = ERR_NOT_ENABLED;
    end else if (fe_opcode_bad) begin
      fe_place_code = ERR_OPCODE;
    end else if (au_recovering && fe_live_event) begin
      fe_place_code = ERR_RECOVERING;
    end else if (fe_snap_misplaced) begin
      fe_place_code = ERR_SNAP_MISPLACED;
    end else if (fe_handle_bad && fe_uses_handle) begin
      fe_place_code = ERR_HANDLE_RANGE;
    end else if (fe_class_bad && fe_is_order) begin
      fe_place_code = ERR_CLASS;
    end else if (fe_is_order && !fe_snap_order && fe_class == CLASS_TIME && fe_elapsed) begin
      fe_place_code = ERR_ELAPSED;
    end else if (fe_timed && !fe_elapsed && fe_past_horizon) begin
      fe_place_code = ERR_PAST_HORIZON;
    end else if (fe_is_order && !fe_snap_order && fe_class == CLASS_DAY && !fe_bucket_open) begin
      fe_place_code = ERR_SESSION_CLOSED;
    end else if (fe_is_order && fe_class == CLASS_GTD && !fe_date_in_ring && !fe_gtd_past ||
                 fe_day_record && !fe_date_past) begin
      fe_place_code = ERR_DATE_RANGE;
    end else if (fe_to_overdue && !ss_overdue_valid) begin
      fe_place_code = ERR_SNAP_MISPLACED;
    end else if (fe_close && !fe_bucket_open) begin
      fe_place_code = ERR_CLOSE_CLOSED;
    end else if (fe_opcode == OPC_ROLL && fe_date_ahead != 1) begin
      fe_place_code = ERR_ROLL_DATE;
    end else if (fe_opcode == OPC_ROLL && fe_bucket_open) begin
      fe_place_code = ERR_ROLL_OPEN;
    end else if (fe_opcode == OPC_ROLL && fe_pool_short) begin
      fe_place_code = ERR_ROLL_POOL;
    end else begin
      fe_place_code = ERR_NONE;
    end
  end

  // A snapshot marker meets only the checks ahead of HANDLE_RANGE, so its
  // decision skips the long tail of the chain.
  assign fe_place_marker_ok = !fe_framing && fe_enabled && !fe_opcode_bad && !fe_snap_misplaced;

  // list and key of the op
  always @* begin
    fe_place_list  = {LIST_W{1'b0}};
    fe_place_key   = {KEY_W{1'b0}};
    fe_place_class = fe_class;
    if (fe_close) begin
      fe_place_list[SESS_BITS-1:0] = fe_bucket;
      fe_place_key[WHEEL_BITS-1:0] = fe_tick[WHEEL_BITS-1:0];
      fe_place_class = fe_elapsed ? CLASS_DAY : CLASS_TIME;
    end else if (fe_is_order && fe_class == CLASS_TIME) begin
      fe_place_list = fe_to_overdue ? ss_overdue_list : fe_rejoin_slot ? fe_level0_list :
        fe_wheel_list;
      fe_place_key[WHEEL_BITS-1:0] = fe_tick[WHEEL_BITS-1:0];
    end else if (fe_is_order && fe_class != CLASS_DAY) begin
      fe_place_list = !fe_gtd_past ? fe_ring_list : fe_to_overdue ? ss_overdue_list :
        fe_record_list;
      fe_place_key[DATE_W-1:0] = fe_date;
    end else if (fe_is_order) begin
      fe_place_list = fe_to_overdue ? ss_overdue_list : fe_day_record ? fe_record_list :
        fe_bucket_list;
      fe_place_key[SESS_W-1:0] = fe_session;
    end else if (fe_opcode == OPC_ROLL) begin
      fe_place_list[SESS_BITS-1:0] = fe_bucket;
      fe_place_key[DATE_W-1:0] = fe_date;
    end
  end

endmodule
