// Tick and cascade engine.
// We track now_tick from time_ns, advance cur toward it with TICKs that skip
// runs of empty level 0 slots, keep the wheel frontiers ahead of cur with
// cascades and push due close lists. The grant only selects: cur, the
// frontiers and the launch flags take precomputed values in the grant cycle,
// and everything else sees a registered copy of the grant one cycle later.
// Results, emitter occupancy and find-next-set results are registered too.
module mg_tick_engine (
    clk,
    rst_n,
    time_ns,
    rg_enable,
    au_init_done,
    au_hold,
    te_now_tick,
    te_edge_ns,
    te_time_locked,
    te_cur,
    te_f0,
    te_f1,
    te_f2,
    te_catching_up,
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
    le_res_valid,
    le_res_src,
    le_res_code,
    le_res_status,
    le_res_head,
    le_res_count,
    te_st_fns_req,
    te_st_fns_level,
    te_st_fns_start,
    st_fns_valid,
    st_fns_found,
    st_fns_index,
    st_co_entry,
    em_l0_pending,
    em_l0_room,
    le_iss_valid,
    le_iss_src,
    le_iss_code,
    le_iss_list,
    le_iss_key,
    le_iss_class,
    ss_bucket_list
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
  input [TIME_W-1:0] time_ns;
  input rg_enable;
  input au_init_done;
  input au_hold;

  // time and wheel state
  output [TICK_W-1:0] te_now_tick;
  output [TIME_W-1:0] te_edge_ns;
  output te_time_locked;
  output [TICK_W-1:0] te_cur;
  output [TICK_W-PAGE_SHIFT-1:0] te_f0;
  output [TICK_W-SUPER_SHIFT-1:0] te_f1;
  output [TICK_W-HYPER_SHIFT-1:0] te_f2;
  output te_catching_up;

  // list engine
  output te_op_valid;
  output [LOP_W-1:0] te_op_code;
  output [NODE_AW-1:0] te_op_node;
  output [LIST_W-1:0] te_op_list;
  output te_op_chain;
  output te_op_first;
  output te_op_chk;
  output [LIST_W-1:0] te_op_chk_lo;
  output [LIST_W-1:0] te_op_chk_hi;
  input le_te_grant;
  input le_res_valid;
  input [SRC_W-1:0] le_res_src;
  input [LOP_W-1:0] le_res_code;
  input [RES_W-1:0] le_res_status;
  input [NODE_AW-1:0] le_res_head;
  input [COUNT_W-1:0] le_res_count;

  // find-next-set
  output te_st_fns_req;
  output [1:0] te_st_fns_level;
  output [L0_BITS-1:0] te_st_fns_start;
  input st_fns_valid;
  input st_fns_found;
  input [L0_BITS-1:0] st_fns_index;

  // checked-out list registers
  // Only the head and count of the cascade register are used.
  /* verilator lint_off UNUSEDSIGNAL */
  input [CO_COUNT*ENTRY_W-1:0] st_co_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // emitter level 0 occupancy
  input em_l0_pending;
  input em_l0_room;

  // issued operations and bucket bindings for the close queue
  input le_iss_valid;
  input [SRC_W-1:0] le_iss_src;
  input [LOP_W-1:0] le_iss_code;
  input [LIST_W-1:0] le_iss_list;
  input [KEY_W-1:0] le_iss_key;
  input [CLASS_W-1:0] le_iss_class;
  input [SESSIONS*LIST_W-1:0] ss_bucket_list;

  localparam PAGE_W = TICK_W - PAGE_SHIFT;
  localparam SUPER_W = TICK_W - SUPER_SHIFT;
  localparam HYPER_W = TICK_W - HYPER_SHIFT;

  localparam [LIST_W-1:0] L0_BASE = LIST_L0_BASE;
  localparam [LIST_W-1:0] L1_BASE = LIST_L1_BASE;
  localparam [LIST_W-1:0] L2_BASE = LIST_L2_BASE;
  localparam [LIST_W-1:0] L3_BASE = LIST_L3_BASE;
  localparam [L0_BITS-1:0] SLOT_LAST = {L0_BITS{1'b1}};
  localparam [L0_BITS-1:0] SLOT_ONE = 1;
  localparam [TICK_W-1:0] TICK_ONE = 1;

  // TICK sequencer states
  localparam TK_W = 2;
  localparam [TK_W-1:0] TK_IDLE = 2'd0;
  localparam [TK_W-1:0] TK_WAIT = 2'd1;
  localparam [TK_W-1:0] TK_SCAN = 2'd2;
  localparam [TK_W-1:0] TK_PEND = 2'd3;

  // The slot bitmaps lag a LINK by 7 issue cycles and the scoreboard covers
  // 16, so a TICK that skips slots must issue within 8 cycles of its
  // find-next-set request.
  localparam FNS_FRESH = 8;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_FRESH = FNS_FRESH;

  // A TICK pushes its slot at S5, the emitter shows it on em_l0_pending a
  // cycle later and we register that, so a level 1 cascade waits this long
  // after the registered grant of a TICK that can push.
  localparam SETTLE_W = 3;
  localparam [SETTLE_W-1:0] TICK_SETTLE = 3'd7;

  // Results of abandoned operations drain out of the pipeline before a
  // cascade starts again.
  localparam DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 4'd9;

  // Time
  wire te_now_lower;

  mg_time_track #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_time_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_ns       (time_ns),
      .te_now_tick   (te_now_tick),
      .te_edge_ns    (te_edge_ns),
      .te_now_lower  (te_now_lower),
      .te_time_locked(te_time_locked)
  );

  // Wheel position and its increments
  reg te_started;
  reg te_live;
  reg [TICK_W-1:0] te_cur_q;
  reg [TICK_W-1:0] te_cur_next;
  wire [PAGE_W-1:0] te_page_plus;
  reg [PAGE_W-1:0] te_f0_q;
  reg [SUPER_W-1:0] te_f1_q;
  reg [HYPER_W-1:0] te_f2_q;
  wire [PAGE_W-1:0] te_f0_plus;
  wire [SUPER_W-1:0] te_f1_plus;
  wire [HYPER_W-1:0] te_f2_plus;

  // Launch flags
  reg te_lt_q;
  reg te_same_page_q;
  reg [L0_BITS-1:0] te_now_slot_q;
  reg te_need0_q;
  reg te_need1_q;
  reg te_need2_q;
  reg te_lower_q;
  reg [SETTLE_W-1:0] te_settle;

  // Registered inputs
  reg te_l0_pending_q;
  reg te_l0_room_q;
  reg te_res_valid_q;
  reg [SRC_W-1:0] te_res_src_q;
  reg [LOP_W-1:0] te_res_code_q;
  reg [RES_W-1:0] te_res_status_q;
  reg [NODE_AW-1:0] te_res_head_q;
  reg [COUNT_W-1:0] te_res_count_q;

  // Hold and fault
  reg te_hold_q;
  reg te_fault_seen;
  reg [DRAIN_W-1:0] te_drain;

  // Operation bundle and its grant
  reg te_op_valid_q;
  reg [LOP_W-1:0] te_op_code_q;
  reg [NODE_AW-1:0] te_op_node_q;
  reg [LIST_W-1:0] te_op_list_q;
  reg te_op_chain_q;
  reg te_op_first_q;
  reg te_op_chk_q;
  reg [LIST_W-1:0] te_op_chk_lo_q;
  reg [LIST_W-1:0] te_op_chk_hi_q;
  reg te_op_tick;
  reg te_op_push;
  reg [2:0] te_op_done;
  reg te_granted_q;
  reg te_granted_tick_q;
  reg te_granted_push_q;

  // TICK in flight
  reg [TK_W-1:0] te_tick_state;
  reg [AGE_W-1:0] te_tick_age;
  reg [TICK_W-1:0] te_tick_target;
  reg [TICK_W-1:0] te_tick_target_next;
  reg te_tick_end;
  reg te_tick_lt_after;
  reg te_tick_push;

  // TICK limit: the now slot in now's page and the waiting close tick
  reg te_limit_q;
  reg [L0_BITS-1:0] te_limit_slot_q;
  reg [L0_BITS-1:0] te_limit_plus_q;
  reg te_limit_last_q;
  reg te_limit_start_q;
  reg te_limit_below_q;
  reg te_limit_same_q;
  reg [L0_BITS-1:0] te_limit_now_q;
  reg te_start_last_q;

  // Find-next-set result of the TICK and its comparisons
  reg te_scan_found_q;
  reg [L0_BITS-1:0] te_scan_index_q;
  reg [L0_BITS-1:0] te_scan_plus_q;
  reg [L0_BITS-1:0] te_scan_minus_q;
  reg te_scan_within_q;
  reg te_scan_last_q;
  reg te_scan_start_q;
  reg te_scan_below_q;

  // Find-next-set request and owner tags
  reg te_fns_req_q;
  reg [1:0] te_fns_level_q;
  reg [L0_BITS-1:0] te_fns_start_q;
  reg te_fns_tick;
  reg [FNS_LAT-1:0] te_fns_tick_tag;
  reg [FNS_LAT-1:0] te_fns_casc_tag;

  // Cascade sequencer
  wire te_casc_idle;
  wire te_casc_reserve;
  wire te_casc_load;
  wire [LOP_W-1:0] te_casc_code;
  wire [NODE_AW-1:0] te_casc_node;
  wire te_casc_chain;
  wire te_casc_chk;
  wire [LIST_W-1:0] te_casc_src;
  wire te_casc_withdraw;
  wire [1:0] te_casc_level;

  // Close queue
  wire te_close_take;
  wire te_close_hold;
  wire te_close_ready;
  wire [LIST_W-1:0] te_close_list;
  wire te_close_clip;
  wire [L0_BITS-1:0] te_close_slot;

  // Results and abandon
  wire te_res_mine = te_res_valid_q & (te_res_src_q == SRC_TE);
  wire te_res_fault = te_res_mine & (te_res_status_q == RES_FAULT);
  wire te_abandon = au_hold | te_res_fault;
  wire te_blocked = ~te_live | au_hold | te_fault_seen | (te_drain != {DRAIN_W{1'b0}});

  // Grants. The arbiter grants only an offered operation, so the grant is
  // used as it comes.
  wire te_grant_tick = le_te_grant & te_op_tick;
  wire te_grant_done0 = le_te_grant & te_op_done[0];
  wire te_grant_done1 = le_te_grant & te_op_done[1];
  wire te_grant_done2 = le_te_grant & te_op_done[2];
  wire te_granted_casc = te_granted_q & ~te_granted_tick_q & ~te_granted_push_q;
  wire te_settled = (te_settle == {SETTLE_W{1'b0}}) & ~(te_granted_tick_q & te_tick_push);

  // TICK launch
  wire te_tick_cancel = te_now_lower | te_abandon;
  wire te_tick_pend = (te_tick_state == TK_PEND) & ~te_granted_tick_q;
  wire te_tick_idle = (te_tick_state == TK_IDLE) | ((te_tick_state == TK_PEND) & te_granted_tick_q);
  wire te_tick_stale = te_tick_pend & te_op_chk_q & (te_tick_age >= AGE_FRESH);
  wire te_tick_withdraw = te_tick_pend & te_op_valid_q & (te_tick_stale | te_tick_cancel | te_close_take);
  wire te_withdraw = te_tick_withdraw | te_casc_withdraw;
  wire te_port_free = ~te_op_valid_q | te_withdraw;
  wire te_tick_ready = ~te_blocked & ~te_tick_cancel & ~te_lower_q & te_l0_room_q & ~te_close_hold;
  wire te_tick_want = te_tick_idle & te_tick_ready & te_lt_q & ~te_need0_q;
  wire te_tick_launch = te_tick_want & te_port_free & ~te_casc_reserve;
  wire te_tick_busy = ~te_tick_idle | te_tick_launch;

  // Find-next-set result, registered with its comparisons
  wire te_tick_result = (te_tick_state == TK_WAIT) & te_fns_tick_tag[FNS_LAT-1];
  wire te_tick_scan = te_tick_result & st_fns_valid & ~te_tick_cancel & ~te_close_hold;
  wire [L0_BITS-1:0] te_start_slot = te_cur_next[L0_BITS-1:0];
  wire [PAGE_W-1:0] te_next_page = te_cur_next[TICK_W-1:PAGE_SHIFT];

  // Select stage. A TICK that lands on a slot the find-next-set saw empty
  // checks that slot too. It then pushes nothing, so the next page can
  // cascade at once.
  wire te_tick_load = (te_tick_state == TK_SCAN) & ~te_tick_cancel & ~te_close_hold;
  wire te_hit = te_scan_found_q & (~te_limit_q | te_scan_within_q);
  wire [L0_BITS-1:0] te_final = te_hit ? te_scan_index_q : (te_limit_q ? te_limit_slot_q : SLOT_LAST);
  wire te_final_last = te_hit ? te_scan_last_q : (~te_limit_q | te_limit_last_q);
  wire [L0_BITS-1:0] te_final_plus = te_hit ? te_scan_plus_q : te_limit_plus_q;
  wire te_final_below = te_hit ? te_scan_below_q : (te_limit_q & te_limit_below_q);
  wire te_final_start = te_hit ? te_scan_start_q : (te_limit_q ? te_limit_start_q : te_start_last_q);
  wire te_skips = ~te_hit | ~te_final_start;
  wire [L0_BITS-1:0] te_skip_last = te_hit ? te_scan_minus_q : te_final;

  // PUSH of a due close list, ahead of any later TICK and of the cascade
  wire te_push_pend = te_op_valid_q & te_op_push;
  wire te_push_want = te_close_ready & ~te_blocked & ~te_abandon & ~te_push_pend & ~te_granted_push_q;
  wire te_push_load = te_push_want & te_port_free;
  wire te_push_busy = te_push_want | te_push_pend;

  // Cascade launch, lowest level first
  wire te_pick0 = te_need0_q & ~te_need1_q & ~te_l0_pending_q & te_settled;
  wire te_pick1 = te_need1_q & ~te_need2_q;
  wire te_pick2 = te_need2_q;
  wire te_casc_normal = ~te_tick_busy & te_port_free & (te_pick0 | te_pick1 | te_pick2);

  // While a TICK that should end the page searches, the level 0 source is
  // checked already, and the check is held until that TICK is granted.
  wire te_casc_early = (te_tick_state == TK_WAIT) & ~te_same_page_q & ~te_need0_q & ~te_need1_q &
    ~te_need2_q;
  wire te_casc_launch = te_casc_idle & ~te_blocked & ~te_abandon & ~te_push_busy &
    (te_casc_normal | te_casc_early);
  wire te_casc_go = (te_casc_level != 2'd0) | (te_need0_q & ~te_l0_pending_q & te_settled);
  wire [L1_BITS-1:0] te_src1_slot = te_f0_q[L1_BITS-1:0] + 1'b1;
  wire [L2_BITS-1:0] te_src2_slot = te_f1_q[L2_BITS-1:0] + 1'b1;
  wire [L3_BITS-1:0] te_src3_slot = te_f2_q[L3_BITS-1:0] + 1'b1;

  reg [1:0] te_casc_pick_level;
  reg [LIST_W-1:0] te_casc_pick_src;
  reg [L0_BITS-1:0] te_casc_pick_slot;
  reg [1:0] te_casc_pick_fns;
  always @(*) begin
    if (te_pick0 | te_casc_early) begin
      te_casc_pick_level = 2'd0;
      te_casc_pick_src   = L1_BASE + {{(LIST_W - L1_BITS) {1'b0}}, te_src1_slot};
      te_casc_pick_slot  = {{(L0_BITS - L1_BITS) {1'b0}}, te_src1_slot};
      te_casc_pick_fns   = FNS_LEVEL1;
    end else if (te_pick1) begin
      te_casc_pick_level = 2'd1;
      te_casc_pick_src   = L2_BASE + {{(LIST_W - L2_BITS) {1'b0}}, te_src2_slot};
      te_casc_pick_slot  = {{(L0_BITS - L2_BITS) {1'b0}}, te_src2_slot};
      te_casc_pick_fns   = FNS_LEVEL2;
    end else begin
      te_casc_pick_level = 2'd2;
      te_casc_pick_src   = L3_BASE + {{(LIST_W - L3_BITS) {1'b0}}, te_src3_slot};
      te_casc_pick_slot  = {{(L0_BITS - L3_BITS) {1'b0}}, te_src3_slot};
      te_casc_pick_fns   = FNS_LEVEL3;
    end
  end

  wire [NODE_AW-1:0] te_co_head = st_co_entry[CO_CASC*ENTRY_W+ENTRY_HEAD_LSB+:NODE_AW];
  wire [COUNT_W-1:0] te_co_count = st_co_entry[CO_CASC*ENTRY_W+ENTRY_COUNT_LSB+:COUNT_W];

  mg_cascade #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_cascade (
      .clk                (clk),
      .rst_n              (rst_n),
      .te_abandon         (te_abandon),
      .te_casc_start      (te_casc_launch),
      .te_casc_start_level(te_casc_pick_level),
      .te_casc_start_src  (te_casc_pick_src),
      .te_casc_start_slot (te_casc_pick_slot),
      .te_casc_fns_valid  (te_fns_casc_tag[FNS_LAT-1] & st_fns_valid),
      .te_casc_go         (te_casc_go),
      .st_fns_found       (st_fns_found),
      .st_fns_index       (st_fns_index),
      .te_tick_busy       (te_tick_busy | te_push_busy),
      .te_tick_want       (te_tick_want),
      .te_casc_granted    (te_granted_casc),
      .te_res_valid       (te_res_mine),
      .le_res_code        (te_res_code_q),
      .le_res_status      (te_res_status_q),
      .le_res_head        (te_res_head_q),
      .le_res_count       (te_res_count_q),
      .te_co_head         (te_co_head),
      .te_co_count        (te_co_count),
      .te_casc_idle       (te_casc_idle),
      .te_casc_reserve    (te_casc_reserve),
      .te_casc_load       (te_casc_load),
      .te_casc_code       (te_casc_code),
      .te_casc_node       (te_casc_node),
      .te_casc_chain      (te_casc_chain),
      .te_casc_chk        (te_casc_chk),
      .te_casc_src        (te_casc_src),
      .te_casc_withdraw   (te_casc_withdraw),
      .te_casc_level      (te_casc_level)
  );

  wire te_casc_done_op = (te_casc_code == LOP_ADVANCE) | (te_casc_code == LOP_CHECKIN);
  wire [2:0] te_casc_done = {
    te_casc_done_op & (te_casc_level == 2'd2),
    te_casc_done_op & (te_casc_level == 2'd1),
    te_casc_done_op & (te_casc_level == 2'd0)
  };

  mg_close_queue #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_close_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .le_iss_valid  (le_iss_valid),
      .le_iss_src    (le_iss_src),
      .le_iss_code   (le_iss_code),
      .le_iss_list   (le_iss_list),
      .le_iss_key    (le_iss_key),
      .le_iss_class  (le_iss_class),
      .ss_bucket_list(ss_bucket_list),
      .te_cur        (te_cur_q),
      .te_cur_next   (te_cur_next),
      .te_push_grant (te_granted_push_q),
      .te_close_take (te_close_take),
      .te_close_hold (te_close_hold),
      .te_close_ready(te_close_ready),
      .te_close_list (te_close_list),
      .te_close_clip (te_close_clip),
      .te_close_slot (te_close_slot)
  );

  // Registered inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_l0_pending_q <= 1'b0;
      te_l0_room_q <= 1'b0;
      te_res_valid_q <= 1'b0;
      te_res_src_q <= SRC_FE;
      te_res_code_q <= LOP_NOP;
      te_res_status_q <= RES_OK;
      te_res_head_q <= {NODE_AW{1'b0}};
      te_res_count_q <= {COUNT_W{1'b0}};
    end else begin
      te_l0_pending_q <= em_l0_pending;
      te_l0_room_q <= em_l0_room;
      te_res_valid_q <= le_res_valid;
      te_res_src_q <= le_res_src;
      te_res_code_q <= le_res_code;
      te_res_status_q <= le_res_status;
      te_res_head_q <= le_res_head;
      te_res_count_q <= le_res_count;
    end
  end

  // Start, hold and fault
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_started <= 1'b0;
      te_live <= 1'b0;
      te_hold_q <= 1'b0;
      te_fault_seen <= 1'b0;
      te_drain <= {DRAIN_W{1'b0}};
    end else begin
      te_started <= te_started | (rg_enable & au_init_done);
      te_live <= te_started;
      te_hold_q <= au_hold;
      if (te_res_fault) begin
        te_fault_seen <= 1'b1;
      end else if (te_hold_q & ~au_hold) begin
        te_fault_seen <= 1'b0;
      end
      if (te_abandon) begin
        te_drain <= DRAIN_CYCLES;
      end else if (te_drain != {DRAIN_W{1'b0}}) begin
        te_drain <= te_drain - 1'b1;
      end
    end
  end

  // Position, two cycles behind now_tick before the first enable
  reg  [TICK_W-1:0] te_now_q;
  wire [TICK_W-1:0] te_now_plus;

  mg_registered_increment #(
      .WIDTH(TICK_W)
  ) u_now_increment (
      .clk(clk),
      .rst_n(rst_n),
      .te_value(te_now_tick),
      .te_sum(te_now_plus)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_now_q <= {TICK_W{1'b0}};
    end else begin
      te_now_q <= te_now_tick;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_cur_q <= {TICK_W{1'b0}};
      te_cur_next <= TICK_ONE;
      te_f0_q <= {PAGE_W{1'b0}};
      te_f1_q <= {SUPER_W{1'b0}};
      te_f2_q <= {HYPER_W{1'b0}};
    end else if (!te_started) begin
      te_cur_q <= te_now_q;
      te_cur_next <= te_now_plus;
      te_f0_q <= te_now_q[TICK_W-1:PAGE_SHIFT];
      te_f1_q <= te_now_q[TICK_W-1:SUPER_SHIFT];
      te_f2_q <= te_now_q[TICK_W-1:HYPER_SHIFT];
    end else begin
      if (te_grant_tick) begin
        te_cur_q <= te_tick_target;
        te_cur_next <= te_tick_target_next;
      end
      if (te_grant_done0) begin
        te_f0_q <= te_f0_plus;
      end
      if (te_grant_done1) begin
        te_f1_q <= te_f1_plus;
      end
      if (te_grant_done2) begin
        te_f2_q <= te_f2_plus;
      end
    end
  end

  assign te_cur = te_cur_q;
  assign te_f0  = te_f0_q;
  assign te_f1  = te_f1_q;
  assign te_f2  = te_f2_q;

  // Launch flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_lt_q <= 1'b0;
      te_same_page_q <= 1'b0;
      te_now_slot_q <= {L0_BITS{1'b0}};
      te_need0_q <= 1'b0;
      te_need1_q <= 1'b0;
      te_need2_q <= 1'b0;
      te_lower_q <= 1'b0;
      te_settle <= {SETTLE_W{1'b0}};
    end else begin
      te_lt_q <= te_grant_tick ? te_tick_lt_after : (te_cur_q < te_now_tick);
      te_same_page_q <= te_now_tick[TICK_W-1:PAGE_SHIFT] == te_cur_next[TICK_W-1:PAGE_SHIFT];
      te_now_slot_q <= te_now_tick[L0_BITS-1:0];
      te_lower_q <= te_now_lower;

      if (te_grant_tick) begin
        te_need0_q <= te_tick_end;
      end else if (te_grant_done0) begin
        te_need0_q <= 1'b0;
      end else begin
        te_need0_q <= te_cur_next[TICK_W-1:PAGE_SHIFT] != te_f0_q;
      end

      if (te_grant_done1) begin
        te_need1_q <= 1'b0;
      end else begin
        te_need1_q <= (te_f1_q == te_f0_q[PAGE_W-1:L1_BITS]) & (&te_f0_q[L1_BITS-1:0]);
      end

      if (te_grant_done2) begin
        te_need2_q <= 1'b0;
      end else begin
        te_need2_q <= (te_f2_q == te_f1_q[SUPER_W-1:L2_BITS]) & (&te_f1_q[L2_BITS-1:0]);
      end

      if (te_granted_tick_q & te_tick_push) begin
        te_settle <= TICK_SETTLE;
      end else if (te_settle != {SETTLE_W{1'b0}}) begin
        te_settle <= te_settle - 1'b1;
      end
    end
  end

  // TICK limit, one cycle behind the flags it combines. It holds still while
  // a find-next-set result is compared with it, so the select stage after
  // sees the same limit.
  wire te_limit_close = te_close_clip & (~te_same_page_q | (te_close_slot < te_now_slot_q));
  wire [L0_BITS-1:0] te_limit_slot = te_limit_close ? te_close_slot : te_now_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_limit_q <= 1'b0;
      te_limit_slot_q <= {L0_BITS{1'b0}};
      te_limit_plus_q <= {L0_BITS{1'b0}};
      te_limit_last_q <= 1'b0;
      te_limit_start_q <= 1'b0;
      te_limit_below_q <= 1'b0;
      te_limit_same_q <= 1'b0;
      te_limit_now_q <= {L0_BITS{1'b0}};
      te_start_last_q <= 1'b0;
    end else if (!te_tick_scan) begin
      te_limit_q <= te_same_page_q | te_close_clip;
      te_limit_slot_q <= te_limit_slot;
      te_limit_plus_q <= te_limit_slot + SLOT_ONE;
      te_limit_last_q <= (te_limit_slot == SLOT_LAST);
      te_limit_start_q <= (te_limit_slot == te_start_slot);
      te_limit_below_q <= te_same_page_q & (te_limit_slot < te_now_slot_q);
      te_limit_same_q <= te_same_page_q;
      te_limit_now_q <= te_now_slot_q;
      te_start_last_q <= (te_start_slot == SLOT_LAST);
    end
  end

  // TICK sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_tick_state <= TK_IDLE;
      te_tick_age <= {AGE_W{1'b0}};
      te_scan_found_q <= 1'b0;
      te_scan_index_q <= {L0_BITS{1'b0}};
      te_scan_plus_q <= {L0_BITS{1'b0}};
      te_scan_minus_q <= {L0_BITS{1'b0}};
      te_scan_within_q <= 1'b0;
      te_scan_last_q <= 1'b0;
      te_scan_start_q <= 1'b0;
      te_scan_below_q <= 1'b0;
      te_tick_target <= {TICK_W{1'b0}};
      te_tick_target_next <= {TICK_W{1'b0}};
      te_tick_end <= 1'b0;
      te_tick_lt_after <= 1'b0;
      te_tick_push <= 1'b0;
    end else begin
      if (te_tick_age != {AGE_W{1'b1}}) begin
        te_tick_age <= te_tick_age + 1'b1;
      end

      if (te_tick_launch) begin
        te_tick_state <= TK_WAIT;
        te_tick_age   <= {AGE_W{1'b0}};
      end else if (te_tick_withdraw | te_tick_idle) begin
        te_tick_state <= TK_IDLE;
      end else if (te_tick_state == TK_WAIT) begin
        if (te_tick_scan) begin
          te_tick_state <= TK_SCAN;
        end else if (te_tick_result | te_tick_cancel) begin
          te_tick_state <= TK_IDLE;
        end
      end else if (te_tick_state == TK_SCAN) begin
        te_tick_state <= te_tick_load ? TK_PEND : TK_IDLE;
      end

      if (te_tick_scan) begin
        te_scan_found_q  <= st_fns_found;
        te_scan_index_q  <= st_fns_index;
        te_scan_plus_q   <= st_fns_index + SLOT_ONE;
        te_scan_minus_q  <= st_fns_index - SLOT_ONE;
        te_scan_within_q <= (st_fns_index <= te_limit_slot_q);
        te_scan_last_q   <= (st_fns_index == SLOT_LAST);
        te_scan_start_q  <= (st_fns_index == te_start_slot);
        te_scan_below_q  <= te_limit_same_q & (st_fns_index < te_limit_now_q);
      end

      if (te_tick_load) begin
        te_tick_target <= {te_next_page, te_final};
        te_tick_target_next <= te_final_last ? {te_page_plus, {L0_BITS{1'b0}}} :
          {te_next_page, te_final_plus};
        te_tick_end <= te_final_last;
        te_tick_lt_after <= ~te_limit_same_q | te_final_below;
        te_tick_push <= te_hit;
      end
    end
  end

  // Operation bundle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_op_code_q <= LOP_NOP;
      te_op_node_q <= {NODE_AW{1'b0}};
      te_op_list_q <= {LIST_W{1'b0}};
      te_op_chain_q <= 1'b0;
      te_op_first_q <= 1'b0;
      te_op_chk_q <= 1'b0;
      te_op_chk_lo_q <= {LIST_W{1'b0}};
      te_op_chk_hi_q <= {LIST_W{1'b0}};
      te_op_tick <= 1'b0;
      te_op_push <= 1'b0;
      te_op_done <= 3'b000;
    end else if (te_tick_load) begin
      te_op_code_q <= LOP_TICK;
      te_op_node_q <= {NODE_AW{1'b0}};
      te_op_list_q <= L0_BASE + {{(LIST_W - L0_BITS) {1'b0}}, te_final};
      te_op_chain_q <= 1'b0;
      te_op_first_q <= 1'b1;
      te_op_chk_q <= te_skips;
      te_op_chk_lo_q <= L0_BASE + {{(LIST_W - L0_BITS) {1'b0}}, te_start_slot};
      te_op_chk_hi_q <= L0_BASE + {{(LIST_W - L0_BITS) {1'b0}}, te_skip_last};
      te_op_tick <= 1'b1;
      te_op_push <= 1'b0;
      te_op_done <= 3'b000;
    end else if (te_casc_load) begin
      te_op_code_q <= te_casc_code;
      te_op_node_q <= te_casc_node;
      te_op_list_q <= te_casc_src;
      te_op_chain_q <= te_casc_chain;
      te_op_first_q <= 1'b0;
      te_op_chk_q <= te_casc_chk;
      te_op_chk_lo_q <= te_casc_src;
      te_op_chk_hi_q <= te_casc_src;
      te_op_tick <= 1'b0;
      te_op_push <= 1'b0;
      te_op_done <= te_casc_done;
    end else if (te_push_load) begin
      te_op_code_q <= LOP_PUSH;
      te_op_node_q <= {NODE_AW{1'b0}};
      te_op_list_q <= te_close_list;
      te_op_chain_q <= 1'b0;
      te_op_first_q <= 1'b1;
      te_op_chk_q <= 1'b0;
      te_op_chk_lo_q <= te_close_list;
      te_op_chk_hi_q <= te_close_list;
      te_op_tick <= 1'b0;
      te_op_push <= 1'b1;
      te_op_done <= 3'b000;
    end
  end

  // No load meets an abandon, and only a load that a withdraw made room for
  // meets a grant, so the grant selects last.
  wire te_load_any = te_tick_load | te_casc_load | te_push_load;
  wire te_valid_kept = te_load_any | (te_op_valid_q & ~te_withdraw & ~te_abandon);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_op_valid_q <= 1'b0;
    end else begin
      te_op_valid_q <= le_te_grant ? te_load_any : te_valid_kept;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_granted_q <= 1'b0;
      te_granted_tick_q <= 1'b0;
      te_granted_push_q <= 1'b0;
    end else begin
      te_granted_q <= le_te_grant;
      te_granted_tick_q <= te_grant_tick;
      te_granted_push_q <= le_te_grant & te_op_push;
    end
  end

  // Find-next-set requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_fns_req_q <= 1'b0;
      te_fns_level_q <= FNS_LEVEL0;
      te_fns_start_q <= {L0_BITS{1'b0}};
      te_fns_tick <= 1'b0;
      te_fns_tick_tag <= {FNS_LAT{1'b0}};
      te_fns_casc_tag <= {FNS_LAT{1'b0}};
    end else begin
      te_fns_req_q <= te_tick_launch | te_casc_launch;
      te_fns_tick  <= te_tick_launch;
      if (te_tick_launch) begin
        te_fns_level_q <= FNS_LEVEL0;
        te_fns_start_q <= te_start_slot;
      end else if (te_casc_launch) begin
        te_fns_level_q <= te_casc_pick_fns;
        te_fns_start_q <= te_casc_pick_slot;
      end

      te_fns_tick_tag <= {te_fns_tick_tag[FNS_LAT-2:0], te_fns_req_q & te_fns_tick} &
        {FNS_LAT{~te_tick_cancel}};
      te_fns_casc_tag <= {te_fns_casc_tag[FNS_LAT-2:0], te_fns_req_q & ~te_fns_tick} &
        {FNS_LAT{~te_abandon}};
    end
  end

  // Increments one cycle behind their registers, which change at most once
  // in any few cycles
  mg_registered_increment #(
      .WIDTH(PAGE_W)
  ) u_page_increment (
      .clk(clk),
      .rst_n(rst_n),
      .te_value(te_next_page),
      .te_sum(te_page_plus)
  );

  mg_registered_increment #(
      .WIDTH(PAGE_W)
  ) u_f0_increment (
      .clk(clk),
      .rst_n(rst_n),
      .te_value(te_f0_q),
      .te_sum(te_f0_plus)
  );

  mg_registered_increment #(
      .WIDTH(SUPER_W)
  ) u_f1_increment (
      .clk(clk),
      .rst_n(rst_n),
      .te_value(te_f1_q),
      .te_sum(te_f1_plus)
  );

  mg_registered_increment #(
      .WIDTH(HYPER_W)
  ) u_f2_increment (
      .clk(clk),
      .rst_n(rst_n),
      .te_value(te_f2_q),
      .te_sum(te_f2_plus)
  );

  // cur follows now_tick late before the first enable
  assign te_catching_up = te_lt_q & te_started;

  // A TICK offered in the cycle after a CLOSE issued may pass the new close
  // tick, so it is withdrawn before the arbiter can grant it.
  assign te_op_valid = te_op_valid_q & ~(te_op_tick & te_close_take);
  assign te_op_code = te_op_code_q;
  assign te_op_node = te_op_node_q;
  assign te_op_list = te_op_list_q;
  assign te_op_chain = te_op_chain_q;
  assign te_op_first = te_op_first_q;
  assign te_op_chk = te_op_chk_q;
  assign te_op_chk_lo = te_op_chk_lo_q;
  assign te_op_chk_hi = te_op_chk_hi_q;

  assign te_st_fns_req = te_fns_req_q;
  assign te_st_fns_level = te_fns_level_q;
  assign te_st_fns_start = te_fns_start_q;
endmodule
