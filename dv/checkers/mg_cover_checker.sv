// Cover points of the verification plan, bound into mg_sweeper

// The covers sample rst_n (as live) while the registers here use it as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_cover_checker (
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
    s_rsp_tvalid,
    s_rsp_tready,
    s_rsp_tdata,
    fe_log_valid,
    fe_log_code,
    fe_urgent,
    fe_near_full,
    fe_snap_begin,
    te_cur,
    te_catching_up,
    em_cnt_protocol,
    em_cnt_dropped,
    em_win_level,
    em_due_level,
    em_l0_pending,
    em_l0_room,
    em_pool_ret_valid,
    ss_open,
    ss_pool_free,
    au_op_valid,
    au_defer,
    au_fault,
    au_clearing,
    au_rebuild_ready,
    au_snapshot,
    au_fault_info,
    au_cnt_scrub_list,
    au_cnt_scrub_mismatch,
    au_op_guard,
    le_au_grant,
    rg_enable,
    le_iss_valid,
    le_iss_src,
    le_iss_code,
    le_iss_list,
    le_res_valid,
    le_res_status,
    le_kill_valid,
    le_kill_amend,
    le_corrected,
    le_uncorrectable,
    le_idle,
    st_co_valid,
    em_pf_used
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

  localparam PF_AW = mg_clog2(PREFETCH_DEPTH);
  localparam TAGS = 1 << TAG_W;
  localparam RECENT = 4;
  localparam CYCLE_W = 32;
  localparam [TICK_W-1:0] HORIZON = {{(TICK_W - 1) {1'b0}}, 1'b1} << WHEEL_BITS;
  localparam [CYCLE_W-1:0] RACE_WINDOW = 72;
  localparam [CYCLE_W-1:0] REPLY_WINDOW = 64;
  localparam [CYCLE_W-1:0] ACCEPT_MEMORY = 1024;
  localparam [CYCLE_W-1:0] WITHHELD = 256;

  input clk;
  input rst_n;
  input [TIME_W-1:0] time_ns;
  input s_evt_tvalid;
  input s_evt_tready;
  input [EVT_W-1:0] s_evt_tdata;
  input s_evt_tlast;
  input m_exp_tvalid;
  input m_exp_tready;
  input [REQ_W-1:0] m_exp_tdata;
  input s_rsp_tvalid;
  input s_rsp_tready;
  // Only the tag, accept, handle and gen fields of a response are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input [RSP_W-1:0] s_rsp_tdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input fe_log_valid;
  input [ERR_W-1:0] fe_log_code;
  input fe_urgent;
  input fe_near_full;
  input fe_snap_begin;
  input [TICK_W-1:0] te_cur;
  input te_catching_up;
  input em_cnt_protocol;
  input em_cnt_dropped;
  input [WIN_BITS:0] em_win_level;
  input [DUE_AW:0] em_due_level;
  input em_l0_pending;
  input em_l0_room;
  input em_pool_ret_valid;
  input [SESSIONS-1:0] ss_open;
  input [POOL_BITS:0] ss_pool_free;
  input au_op_valid;
  input au_defer;
  input au_fault;
  input au_clearing;
  input au_rebuild_ready;
  input au_snapshot;
  // Only the cause and source fields of FAULT_INFO are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] au_fault_info;
  /* verilator lint_on UNUSEDSIGNAL */
  input au_cnt_scrub_list;
  input au_cnt_scrub_mismatch;
  input au_op_guard;
  input le_au_grant;
  input rg_enable;
  input le_iss_valid;
  input [SRC_W-1:0] le_iss_src;
  input [LOP_W-1:0] le_iss_code;
  input [LIST_W-1:0] le_iss_list;
  input le_res_valid;
  input [RES_W-1:0] le_res_status;
  input le_kill_valid;
  input le_kill_amend;
  input le_corrected;
  input le_uncorrectable;
  input le_idle;
  // Only the emitter's checkout register is covered.
  /* verilator lint_off UNUSEDSIGNAL */
  input [CO_COUNT-1:0] st_co_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input [PF_AW:0] em_pf_used;

  reg [CYCLE_W-1:0] cycle;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= {CYCLE_W{1'b0}};
    else cycle <= cycle + 1'b1;
  end

  // Event framing, as the specification defines it
  localparam [1:0] FR_BEAT0 = 2'd0;
  localparam [1:0] FR_BEAT1 = 2'd1;
  localparam [1:0] FR_SKIP = 2'd2;

  reg [1:0] frame;
  // Beat 0 is kept whole and only its opcode, class, handle, gen and session
  // fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [EVT_W-1:0] beat0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire evt_beat = s_evt_tvalid & s_evt_tready;
  wire evt_take = evt_beat & s_evt_tlast & (frame == FR_BEAT1);
  wire framing_first = evt_beat & s_evt_tlast & (frame == FR_BEAT0);
  wire framing_missing = evt_beat & ~s_evt_tlast & (frame == FR_BEAT1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame <= FR_BEAT0;
      beat0 <= {EVT_W{1'b0}};
    end else if (evt_beat) begin
      case (frame)
        FR_BEAT0: begin
          if (!s_evt_tlast) begin
            frame <= FR_BEAT1;
            beat0 <= s_evt_tdata;
          end
        end
        FR_BEAT1: frame <= s_evt_tlast ? FR_BEAT0 : FR_SKIP;
        default: if (s_evt_tlast) frame <= FR_BEAT0;
      endcase
    end
  end

  // Fields of the event taken this cycle
  wire [OPC_W-1:0] evt_opcode = beat0[B0_OPC_LSB+:OPC_W];
  wire [CLASS_W-1:0] evt_class = beat0[B0_CLASS_LSB+:CLASS_W];
  wire [HANDLE_W-1:0] evt_handle = beat0[B0_HANDLE_LSB+:HANDLE_W];
  wire [GEN_W-1:0] evt_gen = beat0[B0_GEN_LSB+:GEN_W];
  wire [SESS_W-1:0] evt_session = beat0[B0_SESS_LSB+:SESS_W];
  wire [TIME_W-1:0] evt_time = s_evt_tdata;
  wire [TIME_W-1:0] evt_whole = evt_time / NS_PER_TICK;
  // The upper bits of the 64-bit quotient are dropped, because every tick
  // fits in 45 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TIME_W-1:0] evt_ceil = evt_whole + {63'd0, (evt_time % NS_PER_TICK) != 0};
  wire [TICK_W-1:0] evt_tick = evt_ceil[TICK_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  wire evt_insert = evt_take & (evt_opcode == OPC_INSERT);
  wire evt_amend = evt_take & (evt_opcode == OPC_AMEND);
  wire evt_snap_order = evt_take & (evt_opcode == OPC_SNAP_ORDER);
  wire evt_remove = evt_take & ((evt_opcode == OPC_CANCEL) | (evt_opcode == OPC_FILL));
  wire evt_touch = evt_remove | evt_amend;
  wire evt_close = evt_take & (evt_opcode == OPC_CLOSE);

  // Requests and replies
  wire req_take = m_exp_tvalid & m_exp_tready;
  wire [TAG_W-1:0] req_tag = m_exp_tdata[REQ_TAG_LSB+:TAG_W];
  wire [CLASS_W-1:0] req_class = m_exp_tdata[REQ_CLASS_LSB+:CLASS_W];
  wire [HANDLE_W-1:0] req_handle = m_exp_tdata[REQ_HANDLE_LSB+:HANDLE_W];
  wire [GEN_W-1:0] req_gen = m_exp_tdata[REQ_GEN_LSB+:GEN_W];
  wire rsp_take = s_rsp_tvalid & s_rsp_tready;
  wire [TAG_W-1:0] rsp_tag = s_rsp_tdata[RSP_TAG_LSB+:TAG_W];
  wire rsp_accept = s_rsp_tdata[RSP_ACCEPT_BIT];
  wire [HANDLE_W-1:0] rsp_handle = s_rsp_tdata[RSP_HANDLE_LSB+:HANDLE_W];
  wire [GEN_W-1:0] rsp_gen = s_rsp_tdata[RSP_GEN_LSB+:GEN_W];

  reg req_valid_q;
  reg req_take_q;
  wire req_rise = m_exp_tvalid & (~req_valid_q | req_take_q);

  // Outstanding requests by tag
  reg [TAGS-1:0] tag_busy;
  reg [HANDLE_W-1:0] tag_handle[0:TAGS-1];
  reg [GEN_W-1:0] tag_gen[0:TAGS-1];

  // Recent CANCEL, FILL and AMEND events and the last accept
  reg [RECENT-1:0] recent_valid;
  reg [HANDLE_W-1:0] recent_handle[0:RECENT-1];
  reg [GEN_W-1:0] recent_gen[0:RECENT-1];
  reg [CYCLE_W-1:0] recent_cycle[0:RECENT-1];
  reg accept_valid;
  reg [HANDLE_W-1:0] accept_handle;
  reg [GEN_W-1:0] accept_gen;
  reg [CYCLE_W-1:0] accept_cycle;
  reg reply_valid;
  reg [HANDLE_W-1:0] reply_handle;
  reg [GEN_W-1:0] reply_gen;
  reg [CYCLE_W-1:0] reply_cycle;

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_take_q <= 1'b0;
      tag_busy <= {TAGS{1'b0}};
      recent_valid <= {RECENT{1'b0}};
      accept_valid <= 1'b0;
      accept_handle <= {HANDLE_W{1'b0}};
      accept_gen <= {GEN_W{1'b0}};
      accept_cycle <= {CYCLE_W{1'b0}};
      reply_valid <= 1'b0;
      reply_handle <= {HANDLE_W{1'b0}};
      reply_gen <= {GEN_W{1'b0}};
      reply_cycle <= {CYCLE_W{1'b0}};
      for (i = 0; i < TAGS; i = i + 1) begin
        tag_handle[i] <= {HANDLE_W{1'b0}};
        tag_gen[i] <= {GEN_W{1'b0}};
      end
      for (i = 0; i < RECENT; i = i + 1) begin
        recent_handle[i] <= {HANDLE_W{1'b0}};
        recent_gen[i] <= {GEN_W{1'b0}};
        recent_cycle[i] <= {CYCLE_W{1'b0}};
      end
    end else begin
      req_valid_q <= m_exp_tvalid;
      req_take_q <= req_take;

      if (fe_snap_begin) begin
        tag_busy <= {TAGS{1'b0}};
      end else begin
        if (rsp_take) tag_busy[rsp_tag] <= 1'b0;
        if (req_take) tag_busy[req_tag] <= 1'b1;
      end
      if (req_take) begin
        tag_handle[req_tag] <= req_handle;
        tag_gen[req_tag] <= req_gen;
      end

      if (evt_touch) begin
        recent_valid <= {recent_valid[RECENT-2:0], 1'b1};
        recent_handle[0] <= evt_handle;
        recent_gen[0] <= evt_gen;
        recent_cycle[0] <= cycle;
        for (i = 1; i < RECENT; i = i + 1) begin
          recent_handle[i] <= recent_handle[i-1];
          recent_gen[i] <= recent_gen[i-1];
          recent_cycle[i] <= recent_cycle[i-1];
        end
      end

      if (rsp_take) begin
        reply_valid <= 1'b1;
        reply_handle <= rsp_handle;
        reply_gen <= rsp_gen;
        reply_cycle <= cycle;
      end
      if (rsp_take && rsp_accept) begin
        accept_valid <= 1'b1;
        accept_handle <= rsp_handle;
        accept_gen <= rsp_gen;
        accept_cycle <= cycle;
      end
    end
  end

  // Matches against the tables
  reg evt_hits_tag;
  reg req_hits_recent;
  reg rsp_hits_recent;
  always @(*) begin
    evt_hits_tag = 1'b0;
    for (i = 0; i < TAGS; i = i + 1) begin
      if (tag_busy[i] && tag_handle[i] == evt_handle && tag_gen[i] == evt_gen) evt_hits_tag = 1'b1;
    end
    req_hits_recent = 1'b0;
    rsp_hits_recent = 1'b0;
    for (i = 0; i < RECENT; i = i + 1) begin
      if (recent_valid[i] && recent_handle[i] == req_handle && recent_gen[i] == req_gen &&
          cycle - recent_cycle[i] <= RACE_WINDOW)
        req_hits_recent = 1'b1;
      if (recent_valid[i] && recent_handle[i] == rsp_handle && recent_gen[i] == rsp_gen &&
          cycle - recent_cycle[i] <= REPLY_WINDOW)
        rsp_hits_recent = 1'b1;
    end
  end

  wire evt_hits_waiting = m_exp_tvalid & (req_handle == evt_handle) & (req_gen == evt_gen);
  wire evt_hits_reply = rsp_take & (rsp_handle == evt_handle) & (rsp_gen == evt_gen);
  wire evt_after_accept = accept_valid & (accept_handle == evt_handle) &
    (accept_gen == evt_gen) & (cycle - accept_cycle <= ACCEPT_MEMORY);
  wire req_after_reply = reply_valid & (reply_handle == req_handle) & (reply_gen == req_gen) &
    (cycle - reply_cycle <= ACCEPT_MEMORY);

  // Withheld grant
  reg [CYCLE_W-1:0] withheld;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) withheld <= {CYCLE_W{1'b0}};
    else if (!m_exp_tvalid || m_exp_tready) withheld <= {CYCLE_W{1'b0}};
    else if (withheld != WITHHELD) withheld <= withheld + 1'b1;
  end

  // Steps of now_tick, taken straight from time_ns. The upper bits of the
  // quotient are dropped as for the event tick.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TIME_W-1:0] now_whole = time_ns / NS_PER_TICK;
  wire [TICK_W-1:0] now_tick = now_whole[TICK_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TICK_W-1:0] now_q;
  reg now_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {TICK_W{1'b0}};
      now_seen <= 1'b0;
    end else begin
      now_q <= now_tick;
      now_seen <= 1'b1;
    end
  end

  wire step_fwd = now_seen & (now_tick > now_q);
  wire step_back = now_seen & (now_tick < now_q);
  wire [TICK_W-1:0] step_size = now_tick - now_q;
  wire step_jump = step_fwd & (step_size > 1);
  wire cross_page = (now_tick >> PAGE_SHIFT) != (now_q >> PAGE_SHIFT);
  wire cross_super = (now_tick >> SUPER_SHIFT) != (now_q >> SUPER_SHIFT);
  wire cross_hyper = (now_tick >> HYPER_SHIFT) != (now_q >> HYPER_SHIFT);

  // cur at page, superpage and hyperpage starts
  reg [TICK_W-1:0] cur_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cur_q <= {TICK_W{1'b0}};
    else cur_q <= te_cur;
  end

  wire cur_step = te_cur == cur_q + 1'b1;
  wire cur_page = cur_step & (te_cur[PAGE_SHIFT-1:0] == {PAGE_SHIFT{1'b0}});
  wire cur_page_end = te_cur[PAGE_SHIFT-1:0] == {PAGE_SHIFT{1'b1}};
  wire cur_super = cur_step & (te_cur[SUPER_SHIFT-1:0] == {SUPER_SHIFT{1'b0}});
  wire cur_hyper = cur_step & (te_cur[HYPER_SHIFT-1:0] == {HYPER_SHIFT{1'b0}});

  // Issued list operations
  wire iss_fe = le_iss_valid & (le_iss_src == SRC_FE);
  wire iss_te = le_iss_valid & (le_iss_src == SRC_TE);
  wire iss_close = iss_fe & (le_iss_code == LOP_CLOSE);
  wire iss_roll = iss_fe & (le_iss_code == LOP_ROLL);
  wire iss_checkout = iss_te & (le_iss_code == LOP_CHECKOUT);
  wire list_l1 = (le_iss_list >= LIST_L1_BASE) & (le_iss_list < LIST_L2_BASE);
  wire list_l2 = (le_iss_list >= LIST_L2_BASE) & (le_iss_list < LIST_L3_BASE);
  wire list_l3 = (le_iss_list >= LIST_L3_BASE) & (le_iss_list < LIST_POOL_BASE);

  reg link_q;
  reg [LIST_W-1:0] link_list_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= 1'b0;
      link_list_q <= {LIST_W{1'b0}};
    end else begin
      link_q <= iss_fe & (le_iss_code == LOP_LINK);
      link_list_q <= le_iss_list;
    end
  end

  // The flush ahead of the clear pass also shows CLEARING with no audit
  // operation, so the settle is told apart by a clear pass seen before it.
  reg cleared;
  reg au_fault_q;
  reg au_defer_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared <= 1'b0;
      au_fault_q <= 1'b0;
      au_defer_q <= 1'b0;
    end else begin
      cleared <= au_clearing & (cleared | au_op_valid);
      au_fault_q <= au_fault;
      au_defer_q <= au_defer;
    end
  end

  // Audit states as the top-level flags show them
  wire fault_hit = le_res_valid & (le_res_status == RES_FAULT);
  wire in_run = ~au_fault;
  wire in_fault = au_fault & ~au_clearing & ~au_rebuild_ready & ~au_snapshot;
  wire in_clear = au_clearing & au_op_valid;
  wire in_settle = au_clearing & ~au_op_valid & cleared;
  wire in_ready = au_rebuild_ready;
  wire in_snap = au_snapshot;

  wire fault_rise = au_fault & ~au_fault_q;
  wire [SRC_W-1:0] fault_src = au_fault_info[8+:SRC_W];
  wire [7:0] fault_cause = au_fault_info[7:0];

  // Events in a row
  reg last_insert_day;
  reg [SESS_W-1:0] last_session;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_insert_day <= 1'b0;
      last_session <= {SESS_W{1'b0}};
    end else if (evt_take) begin
      last_insert_day <= (evt_opcode == OPC_INSERT) & (evt_class == CLASS_DAY);
      last_session <= evt_session;
    end
  end

  // Reset under traffic, sampled without the reset guard
  reg busy_q;
  reg rst_q;
  always @(posedge clk) begin
    busy_q <= s_evt_tvalid | m_exp_tvalid | ~le_idle;
    rst_q <= rst_n;
  end

  wire live = rst_n;

  // Each point is one expression in one cycle. The coverage report finds its
  // count by the label, so labels must stay unique.

  // Opcodes and classes
  c_insert_time: cover property (@(posedge clk) live && evt_insert && evt_class == CLASS_TIME);
  c_insert_day: cover property (@(posedge clk) live && evt_insert && evt_class == CLASS_DAY);
  c_insert_gtd: cover property (@(posedge clk) live && evt_insert && evt_class == CLASS_GTD);
  c_insert_class3: cover property (@(posedge clk) live && evt_insert && evt_class == 2'd3);
  c_cancel: cover property (@(posedge clk) live && evt_take && evt_opcode == OPC_CANCEL);
  c_fill: cover property (@(posedge clk) live && evt_take && evt_opcode == OPC_FILL);
  c_amend_time: cover property (@(posedge clk) live && evt_amend && evt_class == CLASS_TIME);
  c_amend_day: cover property (@(posedge clk) live && evt_amend && evt_class == CLASS_DAY);
  c_amend_gtd: cover property (@(posedge clk) live && evt_amend && evt_class == CLASS_GTD);
  c_close: cover property (@(posedge clk) live && evt_close);
  c_roll: cover property (@(posedge clk) live && evt_take && evt_opcode == OPC_ROLL);
  c_snap_begin: cover property (@(posedge clk) live && evt_take && evt_opcode == OPC_SNAP_BEGIN);
  c_snap_time: cover property (@(posedge clk) live && evt_snap_order && evt_class == CLASS_TIME);
  c_snap_day: cover property (@(posedge clk) live && evt_snap_order && evt_class == CLASS_DAY);
  c_snap_gtd: cover property (@(posedge clk) live && evt_snap_order && evt_class == CLASS_GTD);
  c_snap_end: cover property (@(posedge clk) live && evt_take && evt_opcode == OPC_SNAP_END);
  c_opcode_zero: cover property (@(posedge clk) live && evt_take && evt_opcode == 4'd0);
  c_opcode_high: cover property (@(posedge clk) live && evt_take && evt_opcode > OPC_SNAP_END);
  c_framing_first: cover property (@(posedge clk) live && framing_first);
  c_framing_missing: cover property (@(posedge clk) live && framing_missing);

  // Requests and replies
  c_request_time: cover property (@(posedge clk) live && req_take && req_class == CLASS_TIME);
  c_request_day: cover property (@(posedge clk) live && req_take && req_class == CLASS_DAY);
  c_request_gtd: cover property (@(posedge clk) live && req_take && req_class == CLASS_GTD);
  c_request_overdue: cover property (@(posedge clk) live && req_take && m_exp_tdata[REQ_OVERDUE_BIT]);
  c_reply_accept: cover property (@(posedge clk) live && rsp_take && rsp_accept);
  c_reply_stale: cover property (@(posedge clk) live && rsp_take && !rsp_accept);
  c_reply_protocol: cover property (@(posedge clk) live && em_cnt_protocol);
  c_grant_withheld: cover property (@(posedge clk) live && withheld == WITHHELD);
  c_request_disabled: cover property (@(posedge clk) live && req_take && !rg_enable);

  // Error codes
  c_err_framing: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_FRAMING);
  c_err_opcode: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_OPCODE);
  c_err_not_enabled: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_NOT_ENABLED);
  c_err_elapsed: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_ELAPSED);
  c_err_past_horizon: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_PAST_HORIZON);
  c_err_handle_live: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_HANDLE_LIVE);
  c_err_class: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_CLASS);
  c_err_session_closed: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_SESSION_CLOSED);
  c_err_date_range: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_DATE_RANGE);
  c_err_close_closed: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_CLOSE_CLOSED);
  c_err_roll_date: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_ROLL_DATE);
  c_err_roll_open: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_ROLL_OPEN);
  c_err_roll_pool: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_ROLL_POOL);
  c_err_snap_misplaced: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_SNAP_MISPLACED);
  c_err_recovering: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_RECOVERING);

  // A 16-bit handle field cannot name a handle out of range at full size.
  generate
    if (NODE_AW < HANDLE_W) begin : g_handle_range
      c_err_handle_range: cover property (@(posedge clk) live && fe_log_valid && fe_log_code == ERR_HANDLE_RANGE);
    end
  endgenerate

  // A CANCEL, FILL or AMEND racing an expiry, step by step
  c_race_kill_cancel: cover property (@(posedge clk) live && le_kill_valid && !le_kill_amend);
  c_race_kill_amend: cover property (@(posedge clk) live && le_kill_valid && le_kill_amend);
  c_race_dropped: cover property (@(posedge clk) live && em_cnt_dropped);
  c_race_cancel_committed: cover property (@(posedge clk) live && evt_remove && evt_hits_waiting);
  c_race_amend_committed: cover property (@(posedge clk) live && evt_amend && evt_hits_waiting);
  c_race_cancel_sent: cover property (@(posedge clk) live && evt_remove && evt_hits_tag);
  c_race_amend_sent: cover property (@(posedge clk) live && evt_amend && evt_hits_tag);
  c_race_rise_after_event: cover property (@(posedge clk) live && req_rise && req_hits_recent);
  c_race_accept_same_cycle: cover property (@(posedge clk) live && evt_touch && evt_hits_reply && rsp_accept);
  c_race_stale_same_cycle: cover property (@(posedge clk) live && evt_touch && evt_hits_reply && !rsp_accept);
  c_race_stale_after_event: cover property (@(posedge clk) live && rsp_take && !rsp_accept && rsp_hits_recent);
  c_race_event_after_accept: cover property (@(posedge clk) live && evt_touch && evt_after_accept);
  c_race_request_again: cover property (@(posedge clk) live && req_rise && req_after_reply);

  // Cascades and empty-slot advances
  c_cascade_l1: cover property (@(posedge clk) live && iss_checkout && list_l1);
  c_cascade_l2: cover property (@(posedge clk) live && iss_checkout && list_l2);
  c_cascade_l3: cover property (@(posedge clk) live && iss_checkout && list_l3);
  c_advance: cover property (@(posedge clk) live && iss_te && le_iss_code == LOP_ADVANCE);
  c_page_end_pending: cover property (@(posedge clk) live && cur_page_end && em_l0_pending);
  c_l0_no_room: cover property (@(posedge clk) live && !em_l0_room);

  // Time steps and catch-up
  c_step_in_page: cover property (@(posedge clk) live && step_jump && !cross_page);
  c_step_page: cover property (@(posedge clk) live && step_jump && cross_page && !cross_super);
  c_step_super: cover property (@(posedge clk) live && step_jump && cross_super && !cross_hyper);
  c_step_hyper: cover property (@(posedge clk) live && step_jump && cross_hyper && step_size < HORIZON);
  c_step_horizon: cover property (@(posedge clk) live && step_fwd && step_size >= HORIZON);
  c_step_back_in_page: cover property (@(posedge clk) live && step_back && !cross_page);
  c_step_back_page: cover property (@(posedge clk) live && step_back && cross_page);
  c_catching_up: cover property (@(posedge clk) live && te_catching_up);
  c_cur_page: cover property (@(posedge clk) live && cur_page);
  c_cur_super: cover property (@(posedge clk) live && cur_super);
  c_cur_hyper: cover property (@(posedge clk) live && cur_hyper);

  // Sessions, close ticks and the pool
  c_close_waits: cover property (@(posedge clk) live && evt_close && evt_tick > te_cur);
  c_close_late: cover property (@(posedge clk) live && evt_close && evt_time != 0 && evt_tick <= te_cur);
  c_close_at_zero: cover property (@(posedge clk) live && evt_close && evt_time == 0);
  c_close_behind_insert: cover property (@(posedge clk) live && evt_close && last_insert_day && last_session == evt_session);
  c_close_push: cover property (@(posedge clk) live && iss_te && le_iss_code == LOP_PUSH);
  c_roll_during_drain: cover property (@(posedge clk) live && iss_roll && st_co_valid[CO_EMIT]);
  c_pool_return: cover property (@(posedge clk) live && em_pool_ret_valid);
  c_pool_empty: cover property (@(posedge clk) live && ss_pool_free == 0);
  c_buckets_all_closed: cover property (@(posedge clk) live && ss_open == {SESSIONS{1'b0}});
  c_insert_near_cur: cover property (@(posedge clk) live && evt_insert && evt_class == CLASS_TIME && evt_tick == te_cur + 1'b1);

  // Queues at their limits
  c_window_full: cover property (@(posedge clk) live && em_win_level == WINDOW);
  c_prefetch_full: cover property (@(posedge clk) live && em_pf_used == PREFETCH_DEPTH);
  c_skid_urgent: cover property (@(posedge clk) live && fe_urgent);
  c_skid_near_full: cover property (@(posedge clk) live && fe_near_full);
  c_due_many: cover property (@(posedge clk) live && em_due_level > SESSIONS);

  // List pipeline hazards
  c_link_then_unlink: cover property (@(posedge clk) live && link_q && iss_fe && le_iss_code == LOP_UNLINK && le_iss_list == link_list_q);
  c_head_mismatch: cover property (@(posedge clk) live && le_res_valid && le_res_status == RES_MISMATCH);
  c_range_skip: cover property (@(posedge clk) live && le_res_valid && le_res_status == RES_SKIP);

  // Faults, by audit state, source and cause
  c_fault_in_run: cover property (@(posedge clk) live && fault_hit && in_run);
  c_fault_in_clear: cover property (@(posedge clk) live && fault_hit && in_clear);
  c_fault_in_settle: cover property (@(posedge clk) live && fault_hit && in_settle);
  c_fault_in_ready: cover property (@(posedge clk) live && fault_hit && in_ready);
  c_fault_in_snapshot: cover property (@(posedge clk) live && fault_hit && in_snap);
  c_fault_from_fe: cover property (@(posedge clk) live && fault_rise && fault_src == SRC_FE);
  c_fault_from_te: cover property (@(posedge clk) live && fault_rise && fault_src == SRC_TE);
  c_fault_from_em: cover property (@(posedge clk) live && fault_rise && fault_src == SRC_EM);
  c_fault_from_au: cover property (@(posedge clk) live && fault_rise && fault_src == SRC_AU);
  c_fault_scrub_cause: cover property (@(posedge clk) live && fault_rise && fault_cause == 8'd2);
  c_fault_due_kept: cover property (@(posedge clk) live && au_defer && !au_defer_q && em_due_level != 0);
  c_snap_abandons: cover property (@(posedge clk) live && fe_snap_begin && (em_win_level != 0 || m_exp_tvalid));
  c_insert_in_snapshot: cover property (@(posedge clk) live && evt_insert && in_snap);

  // CLOSE and ROLL in every audit state
  c_close_in_fault: cover property (@(posedge clk) live && iss_close && in_fault);
  c_close_in_clearing: cover property (@(posedge clk) live && iss_close && au_clearing);
  c_close_in_ready: cover property (@(posedge clk) live && iss_close && in_ready);
  c_close_in_snapshot: cover property (@(posedge clk) live && iss_close && in_snap);
  c_roll_in_fault: cover property (@(posedge clk) live && iss_roll && in_fault);
  c_roll_in_clearing: cover property (@(posedge clk) live && iss_roll && au_clearing);
  c_roll_in_ready: cover property (@(posedge clk) live && iss_roll && in_ready);
  c_roll_in_snapshot: cover property (@(posedge clk) live && iss_roll && in_snap);

  // Storage errors and the scrubber
  c_corrected: cover property (@(posedge clk) live && le_corrected);
  c_uncorrectable: cover property (@(posedge clk) live && le_uncorrectable);
  c_scrub_list: cover property (@(posedge clk) live && au_cnt_scrub_list);
  c_scrub_mismatch: cover property (@(posedge clk) live && au_cnt_scrub_mismatch);
  c_scrub_guarded: cover property (@(posedge clk) live && au_op_valid && au_op_guard && le_au_grant);

  // Reset under traffic
  c_reset_busy: cover property (@(posedge clk) !rst_n && rst_q && busy_q);

endmodule

bind mg_sweeper mg_cover_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_cover_checker (
    .em_pf_used(u_emitter.em_pf_used),
    .*
);
