// We drain each due list into a short prefetch queue and send its orders one
// per grant, with tags bound at the handshake. A list keeps its due-queue
// entry until its last request is committed, so a fault can still put it
// back. Replies close entries of the request window, a stale-reject only once
// the events ahead of it have settled, and a kill from the list engine drops a
// waiting request or marks a committed or sent one.
module mg_emitter (
    clk,
    rst_n,
    m_exp_tvalid,
    m_exp_tready,
    m_exp_tdata,
    m_exp_tlast,
    s_rsp_tvalid,
    s_rsp_tready,
    s_rsp_tdata,
    s_evt_tvalid,
    s_evt_tready,
    s_evt_tlast,
    fe_evt_settled,
    le_fe_grant,
    fe_op_arrived,
    em_op_valid,
    em_op_code,
    em_op_node,
    em_op_gen,
    em_op_list,
    em_op_chain,
    em_op_first,
    le_em_grant,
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
    le_em_order_s4,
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
    fe_reuse_node,
    em_reuse_hit,
    em_reuse_gen,
    em_reuse_slot,
    fe_reused,
    fe_reused_slot,
    te_cur,
    au_hold,
    fe_snap_begin,
    fe_snap_end,
    ss_overdue_valid,
    ss_overdue_list,
    em_pool_ret_valid,
    em_pool_ret_list,
    em_l0_pending,
    em_l0_room,
    em_l0_queued,
    em_cnt_request,
    em_cnt_accept,
    em_cnt_stale_reject,
    em_cnt_protocol,
    em_cnt_dropped,
    em_win_level,
    em_due_level,
    em_due_unretired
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

  // expiry requests
  output m_exp_tvalid;
  input m_exp_tready;
  output [REQ_W-1:0] m_exp_tdata;
  output m_exp_tlast;

  // book verdicts
  input s_rsp_tvalid;
  output s_rsp_tready;
  input [RSP_W-1:0] s_rsp_tdata;

  // event arrivals and settles, for deferred stale-rejects
  input s_evt_tvalid;
  input s_evt_tready;
  input s_evt_tlast;
  input fe_evt_settled;
  input le_fe_grant;
  input [EVT_COUNT_W-1:0] fe_op_arrived;

  // list engine requests
  output em_op_valid;
  output [LOP_W-1:0] em_op_code;
  output [NODE_AW-1:0] em_op_node;
  output [GEN_W-1:0] em_op_gen;
  output [LIST_W-1:0] em_op_list;
  output em_op_chain;
  output em_op_first;
  input le_em_grant;

  // list engine results
  input le_res_valid;
  input [SRC_W-1:0] le_res_src;
  input [LOP_W-1:0] le_res_code;
  input [RES_W-1:0] le_res_status;
  input [NODE_AW-1:0] le_res_node;
  input [GEN_W-1:0] le_res_gen;
  input [CLASS_W-1:0] le_res_class;
  input [KEY_W-1:0] le_res_key;
  // The list of a result is known here from the operation it answers.
  /* verilator lint_off UNUSEDSIGNAL */
  input [LIST_W-1:0] le_res_list;
  /* verilator lint_on UNUSEDSIGNAL */
  input [NODE_AW-1:0] le_res_head;
  input [COUNT_W-1:0] le_res_count;

  // node and stored generation of the operation at S4, a cycle ahead of its
  // result, for the window's gone check of a POP
  input [GEN_W+NODE_AW-1:0] le_em_order_s4;

  // due lists
  input le_due_push;
  input [LIST_W-1:0] le_due_list;

  // liveness lookup and kill
  input le_q_valid;
  input [NODE_AW-1:0] le_q_node;
  input [GEN_W-1:0] le_q_gen;
  input le_q_any_gen;
  output em_q_live;
  input le_kill_valid;
  input [NODE_AW-1:0] le_kill_node;
  input [GEN_W-1:0] le_kill_gen;
  input le_kill_amend;

  // refiled orders waiting for their UNLINK, for a reusing INSERT
  input [NODE_AW-1:0] fe_reuse_node;
  output em_reuse_hit;
  output [GEN_W-1:0] em_reuse_gen;
  output [WIN_BITS-1:0] em_reuse_slot;
  input fe_reused;
  input [WIN_BITS-1:0] fe_reused_slot;

  // Requests carry the low 32 bits of a tick.
  /* verilator lint_off UNUSEDSIGNAL */
  input [TICK_W-1:0] te_cur;
  /* verilator lint_on UNUSEDSIGNAL */
  input au_hold;
  input fe_snap_begin;
  input fe_snap_end;

  // overdue list of a rebuild
  input ss_overdue_valid;
  input [LIST_W-1:0] ss_overdue_list;

  // pool returns and level 0 occupancy
  output em_pool_ret_valid;
  output [LIST_W-1:0] em_pool_ret_list;
  output em_l0_pending;
  output em_l0_room;
  output [L0_SLOTS-1:0] em_l0_queued;

  // counters and levels
  output em_cnt_request;
  output em_cnt_accept;
  output em_cnt_stale_reject;
  output em_cnt_protocol;
  output em_cnt_dropped;
  output [WIN_BITS:0] em_win_level;
  output [DUE_AW:0] em_due_level;
  // due lists not yet retired, for LEVELS
  output [DUE_AW:0] em_due_unretired;

  // Registered outputs
  reg m_exp_tvalid;
  reg [REQ_W-1:0] m_exp_tdata;
  reg s_rsp_tready;
  reg em_pool_ret_valid;
  reg [LIST_W-1:0] em_pool_ret_list;
  reg em_cnt_request;
  reg em_cnt_accept;
  reg em_cnt_stale_reject;
  reg em_cnt_protocol;
  reg em_cnt_dropped;

  localparam PF_AW = mg_clog2(PREFETCH_DEPTH);

  // Level 0 pushes that can land after em_l0_room was sampled: the TICK
  // being decided and six more in the pipeline or in a registered copy.
  localparam L0_MARGIN = 7;

  localparam [LIST_W-1:0] POOL_FIRST = LIST_POOL_BASE;

  // Reply register and event arrival
  reg em_rsp_valid;
  reg [RSP_W-1:0] em_rsp_data;
  reg em_evt_arrived;
  wire em_evt_arriving = s_evt_tvalid && s_evt_tready && s_evt_tlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_rsp_tready   <= 1'b0;
      em_rsp_valid   <= 1'b0;
      em_evt_arrived <= 1'b0;
    end else begin
      s_rsp_tready   <= 1'b1;
      em_rsp_valid   <= s_rsp_tvalid && s_rsp_tready;
      em_evt_arrived <= em_evt_arriving;
    end
  end

  always @(posedge clk) begin
    if (s_rsp_tvalid && s_rsp_tready) begin
      em_rsp_data <= s_rsp_tdata;
    end
  end

  // Submodule wires
  wire [WIN_BITS-1:0] em_op_slot;
  wire em_grant_unlink;
  wire em_pf_overdue;
  wire em_res_pop;
  wire em_res_pop_ok;
  wire em_seq_active;
  wire [DUE_AW-1:0] em_seq_index;
  wire em_ret_valid;
  wire [DUE_AW-1:0] em_ret_index;
  wire [LIST_W-1:0] em_due_stored_head;
  wire [LIST_W-1:0] em_due_head;
  wire [DUE_AW-1:0] em_due_head_index;
  wire em_due_taken;
  wire [DUE_AW-1:0] em_due_oldest;
  wire [LIST_W-1:0] em_due_oldest_list;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DUE_AW:0] em_due_held;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DUE_AW:0] em_due_l0_count;
  wire em_due_pop;
  wire em_due_front;
  wire em_due_retire;
  wire em_pf_ready;
  wire em_pf_head_valid;
  wire em_pf_head_drop;
  wire [NODE_AW-1:0] em_pf_head_node;
  wire [GEN_W-1:0] em_pf_head_gen;
  wire [CLASS_W-1:0] em_pf_head_class;
  wire [KEY_W-1:0] em_pf_head_key;
  wire [DUE_AW-1:0] em_pf_head_index;
  wire [PF_AW:0] em_pf_used;
  wire em_pf_oldest;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire em_pf_remove;
  /* verilator lint_on UNUSEDSIGNAL */
  wire em_pf_live;
  wire em_pf_killed;
  wire em_pf_take;
  wire em_pf_write;
  wire em_pf_head_gone;
  wire em_gone_valid;
  wire [NODE_AW-1:0] em_gone_node;
  wire [GEN_W-1:0] em_gone_gen;
  wire em_win_gone_hit;
  wire em_win_live;
  wire em_win_tag_busy;
  wire em_win_collide;
  wire em_unlink_valid;
  wire [WIN_BITS-1:0] em_unlink_slot;
  wire [NODE_AW-1:0] em_unlink_node;
  wire [GEN_W-1:0] em_unlink_gen;
  wire em_win_accept;
  wire em_win_stale;
  wire em_win_protocol;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIN_BITS:0] em_win_held_count;
  wire [EVT_COUNT_W-1:0] em_win_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output request register
  reg em_out_full;
  reg [NODE_AW-1:0] em_out_node;
  reg [GEN_W-1:0] em_out_gen;
  reg [CLASS_W-1:0] em_out_class;
  reg [REQ_KEY_W-1:0] em_out_key;
  reg em_out_killed;
  reg em_out_amended;
  reg em_out_gone;
  reg em_out_overdue;
  reg [DUE_AW-1:0] em_out_index;
  reg [TAG_W-1:0] em_send_count;

  // SNAP_END puts the overdue list in front of everything, while the hold
  // still keeps the sequencer idle.
  assign em_due_front = fe_snap_end && ss_overdue_valid;

  // Retirement
  // The oldest checked-out list retires once its drain is over and none of
  // its orders waits uncommitted in the prefetch queue or the request
  // register. Until then a fault can still put it back, so it keeps its
  // level 0 slot and its pool binding. Nothing retires in a hold, which keeps
  // the rewound queue as it was at the fault.
  wire em_oldest_seq = em_seq_active && (em_seq_index == em_due_oldest);
  wire em_oldest_ret = em_ret_valid && (em_ret_index == em_due_oldest);
  wire em_oldest_out = em_out_full && !m_exp_tvalid && (em_out_index == em_due_oldest);

  assign em_due_retire = em_due_taken && !au_hold && !em_oldest_seq && !em_oldest_ret &&
    !em_pf_oldest && !em_oldest_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_pool_ret_valid <= 1'b0;
      em_pool_ret_list  <= {LIST_W{1'b0}};
    end else begin
      em_pool_ret_valid <= em_due_retire && (em_due_oldest_list >= POOL_FIRST);
      if (em_due_retire) begin
        em_pool_ret_list <= em_due_oldest_list;
      end
    end
  end

  // Level 0 lists on the queue, checked out or not yet retired
  assign em_l0_pending = (em_due_l0_count != {(DUE_AW + 1) {1'b0}});
  assign em_due_unretired = em_due_held;
  assign em_l0_room = (em_due_l0_count + L0_MARGIN <= DUE_L0_LIMIT);

  // Prefetch writes. Every POP result writes the free entry, and only a good
  // one takes it. Popped orders are kept through a hold and dropped by the
  // snapshot, like the rest of the queue.
  wire em_pf_fill = em_res_pop && !fe_snap_begin;

  assign em_pf_write = em_res_pop_ok && !fe_snap_begin;

  // Request key of the prefetch head
  // The queue keeps the stored key, and the request key is made on the way
  // to the request register, away from the result bus.
  wire [REQ_KEY_W-1:0] em_time_key;
  reg  [REQ_KEY_W-1:0] em_head_req_key;

  generate
    if (WHEEL_BITS < REQ_KEY_W) begin : g_time_key
      localparam HIGH_W = REQ_KEY_W - WHEEL_BITS;

      // cur one cycle late is still at or past the tick of every due order
      reg [WHEEL_BITS-1:0] em_cur_low;
      reg [HIGH_W-1:0] em_cur_high;
      reg [HIGH_W-1:0] em_cur_high_less;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          em_cur_low <= {WHEEL_BITS{1'b0}};
          em_cur_high <= {HIGH_W{1'b0}};
          em_cur_high_less <= {HIGH_W{1'b0}};
        end else begin
          em_cur_low <= te_cur[WHEEL_BITS-1:0];
          em_cur_high <= te_cur[REQ_KEY_W-1:WHEEL_BITS];
          em_cur_high_less <= te_cur[REQ_KEY_W-1:WHEEL_BITS] - 1'b1;
        end
      end

      // The tick is the latest one at or before cur with the stored low bits
      wire em_key_wrapped = em_pf_head_key[WHEEL_BITS-1:0] > em_cur_low;
      assign em_time_key = {
        em_key_wrapped ? em_cur_high_less : em_cur_high, em_pf_head_key[WHEEL_BITS-1:0]
      };
    end else begin : g_time_key_wide
      assign em_time_key = em_pf_head_key[REQ_KEY_W-1:0];
    end
  endgenerate

  always @(*) begin
    em_head_req_key = {REQ_KEY_W{1'b0}};
    case (em_pf_head_class)
      CLASS_TIME: em_head_req_key = em_time_key;
      CLASS_DAY: em_head_req_key[SESS_W-1:0] = em_pf_head_key[SESS_W-1:0];
      default: em_head_req_key[DATE_W-1:0] = em_pf_head_key[DATE_W-1:0];
    endcase
  end

  // Request register moves
  // A kill or a LINK at S5 compares its node with the prefetch head and the
  // request register late in the cycle. We keep those compares off the load
  // enables and the window check. The register loads a valid head whether or
  // not it is dropped in this cycle, and the drop only clears em_out_full
  // and keeps TVALID low. A register dropped while full is free one cycle
  // later, which costs one idle cycle after such a drop.
  wire em_q_reuse = le_q_valid && le_q_any_gen;
  wire em_handshake = m_exp_tvalid && m_exp_tready;
  wire em_out_kill = le_kill_valid && em_out_full && !em_out_killed && !em_out_amended &&
    (em_out_node == le_kill_node) && (em_out_gen == le_kill_gen);

  // A LINK of a new order on the handle ends the exception that lets a gone
  // copy be requested, so it drops the copy while it is still uncommitted.
  wire em_out_reuse = em_q_reuse && em_out_full && em_out_gone && (em_out_node == le_q_node);
  wire em_out_drop = (em_out_kill || em_out_reuse) && !m_exp_tvalid;
  wire em_out_mark = em_out_kill && m_exp_tvalid;
  wire em_out_abandon = fe_snap_begin && !m_exp_tvalid;
  wire em_out_gone_hit = em_gone_valid && (em_out_node == em_gone_node) &&
    (em_out_gen == em_gone_gen);
  wire em_out_free = !em_out_full || em_handshake || em_out_abandon;
  wire em_out_load = em_out_free && em_pf_head_valid && !fe_snap_begin;
  wire em_out_stay = em_out_full && !em_out_free;

  assign em_pf_take = em_out_load && em_pf_ready;

  // TVALID rises only with a free tag and no busy window entry for the order
  // While TVALID is high its next value only matters after a handshake, so
  // the rise check assumes one whenever TVALID is high. This keeps
  // m_exp_tready off the window compares, and it selects TVALID's next value
  // in the last gate before the flop.
  wire em_check_free = !em_out_full || m_exp_tvalid || em_out_abandon;
  wire em_check_load = em_check_free && em_pf_head_valid && !fe_snap_begin;
  wire em_check_stay = em_out_full && !em_check_free;
  wire [NODE_AW-1:0] em_next_node = em_check_load ? em_pf_head_node : em_out_node;
  wire [GEN_W-1:0] em_next_gen = em_check_load ? em_pf_head_gen : em_out_gen;
  wire [WIN_BITS-1:0] em_next_slot = em_send_count[WIN_BITS-1:0] +
    {{(WIN_BITS - 1) {1'b0}}, m_exp_tvalid};
  wire em_self_collide = m_exp_tvalid && em_check_load && (em_pf_head_node == em_out_node) &&
    (em_pf_head_gen == em_out_gen);
  wire em_may_rise = (em_check_load || em_check_stay) && !au_hold && !em_win_tag_busy &&
    !em_win_collide && !em_self_collide;
  wire em_rise = em_may_rise && (em_check_load ? !em_pf_head_drop : !em_out_drop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_exp_tvalid <= 1'b0;
      em_out_full <= 1'b0;
      em_out_killed <= 1'b0;
      em_out_amended <= 1'b0;
      em_out_gone <= 1'b0;
      em_send_count <= {TAG_W{1'b0}};
    end else begin
      m_exp_tvalid <= m_exp_tvalid ? (!m_exp_tready || em_rise) : em_rise;
      em_out_full  <= em_pf_take || (em_out_stay && !em_out_drop);
      if (em_out_load) begin
        em_out_killed  <= 1'b0;
        em_out_amended <= 1'b0;
      end else if (em_out_mark) begin
        em_out_killed  <= !le_kill_amend;
        em_out_amended <= le_kill_amend;
      end
      if (em_out_load) begin
        em_out_gone <= em_pf_head_gone;
      end else if (em_out_gone_hit) begin
        em_out_gone <= 1'b1;
      end
      if (em_handshake) begin
        em_send_count <= em_send_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (em_out_load) begin
      em_out_node <= em_pf_head_node;
      em_out_gen <= em_pf_head_gen;
      em_out_class <= em_pf_head_class;
      em_out_key <= em_head_req_key;
      em_out_overdue <= em_pf_overdue;
      em_out_index <= em_pf_head_index;
    end
  end

  // Request fields
  always @(*) begin
    m_exp_tdata = {REQ_W{1'b0}};
    m_exp_tdata[REQ_TAG_LSB+:TAG_W] = em_send_count;
    m_exp_tdata[REQ_CLASS_LSB+:CLASS_W] = em_out_class;
    m_exp_tdata[REQ_OVERDUE_BIT] = em_out_overdue;
    m_exp_tdata[REQ_HANDLE_LSB+:NODE_AW] = em_out_node;
    m_exp_tdata[REQ_GEN_LSB+:GEN_W] = em_out_gen;
    m_exp_tdata[REQ_KEY_LSB+:REQ_KEY_W] = em_out_key;
  end

  assign m_exp_tlast = 1'b1;

  // Liveness lookup
  wire em_out_live = em_out_full && !em_out_killed && !em_out_amended && !em_out_gone &&
    (em_out_node == le_q_node) && (le_q_any_gen || (em_out_gen == le_q_gen));

  assign em_q_live = le_q_valid && (em_pf_live || em_out_live || em_win_live);

  // Counter pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_cnt_request <= 1'b0;
      em_cnt_accept <= 1'b0;
      em_cnt_stale_reject <= 1'b0;
      em_cnt_protocol <= 1'b0;
      em_cnt_dropped <= 1'b0;
    end else begin
      em_cnt_request <= em_handshake;
      em_cnt_accept <= em_win_accept;
      em_cnt_stale_reject <= em_win_stale;
      em_cnt_protocol <= em_win_protocol;
      em_cnt_dropped <= em_pf_killed || (em_out_kill && !m_exp_tvalid);
    end
  end

  // Units
  mg_drain #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_drain (
      .clk               (clk),
      .rst_n             (rst_n),
      .le_em_grant       (le_em_grant),
      .le_res_valid      (le_res_valid),
      .le_res_src        (le_res_src),
      .le_res_code       (le_res_code),
      .le_res_status     (le_res_status),
      .le_res_head       (le_res_head),
      .le_res_count      (le_res_count),
      .au_hold           (au_hold),
      .le_due_push       (le_due_push),
      .em_due_head       (em_due_head),
      .em_due_head_index (em_due_head_index),
      .em_due_stored_head(em_due_stored_head),
      .em_due_level      (em_due_level),
      .ss_overdue_valid  (ss_overdue_valid),
      .ss_overdue_list   (ss_overdue_list),
      .em_pf_used        (em_pf_used),
      .em_out_full       (em_out_full),
      .em_unlink_valid   (em_unlink_valid),
      .em_unlink_slot    (em_unlink_slot),
      .em_unlink_node    (em_unlink_node),
      .em_unlink_gen     (em_unlink_gen),
      .em_op_valid       (em_op_valid),
      .em_op_code        (em_op_code),
      .em_op_node        (em_op_node),
      .em_op_gen         (em_op_gen),
      .em_op_list        (em_op_list),
      .em_op_chain       (em_op_chain),
      .em_op_first       (em_op_first),
      .em_op_slot        (em_op_slot),
      .em_grant_unlink   (em_grant_unlink),
      .em_due_pop        (em_due_pop),
      .em_pf_overdue     (em_pf_overdue),
      .em_res_pop        (em_res_pop),
      .em_res_pop_ok     (em_res_pop_ok),
      .em_seq_active     (em_seq_active),
      .em_seq_index      (em_seq_index),
      .em_ret_valid      (em_ret_valid),
      .em_ret_index      (em_ret_index)
  );

  mg_due_queue #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_due_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .le_due_push       (le_due_push),
      .le_due_list       (le_due_list),
      .em_due_front      (em_due_front),
      .em_due_front_list (ss_overdue_list),
      .em_due_pop        (em_due_pop),
      .em_due_stored_head(em_due_stored_head),
      .em_due_head       (em_due_head),
      .em_due_head_index (em_due_head_index),
      .em_due_retire     (em_due_retire),
      .em_due_rewind     (au_hold),
      .em_due_taken      (em_due_taken),
      .em_due_oldest     (em_due_oldest),
      .em_due_oldest_list(em_due_oldest_list),
      .em_due_count      (em_due_level),
      .em_due_held       (em_due_held),
      .em_due_l0_count   (em_due_l0_count),
      .em_due_l0_queued  (em_l0_queued)
  );

  mg_prefetch #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_prefetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .em_pf_fill        (em_pf_fill),
      .em_pf_write       (em_pf_write),
      .em_pf_write_node  (le_res_node),
      .em_pf_write_gen   (le_res_gen),
      .em_pf_write_class (le_res_class),
      .em_pf_write_key   (le_res_key),
      .em_pf_write_index (em_seq_index),
      .em_pf_write_gone  (em_win_gone_hit),
      .em_pf_take        (em_pf_take),
      .em_pf_abandon     (fe_snap_begin),
      .em_pf_ready       (em_pf_ready),
      .em_pf_head_valid  (em_pf_head_valid),
      .em_pf_head_drop   (em_pf_head_drop),
      .em_pf_head_node   (em_pf_head_node),
      .em_pf_head_gen    (em_pf_head_gen),
      .em_pf_head_class  (em_pf_head_class),
      .em_pf_head_key    (em_pf_head_key),
      .em_pf_head_index  (em_pf_head_index),
      .em_pf_head_gone   (em_pf_head_gone),
      .em_pf_oldest_index(em_due_oldest),
      .em_pf_oldest      (em_pf_oldest),
      .em_pf_used        (em_pf_used),
      .em_pf_remove      (em_pf_remove),
      .le_q_node         (le_q_node),
      .le_q_gen          (le_q_gen),
      .le_q_any_gen      (le_q_any_gen),
      .em_pf_live        (em_pf_live),
      .le_kill_valid     (le_kill_valid),
      .le_kill_node      (le_kill_node),
      .le_kill_gen       (le_kill_gen),
      .em_pf_killed      (em_pf_killed),
      .em_pf_reuse       (em_q_reuse),
      .em_gone_valid     (em_gone_valid),
      .em_gone_node      (em_gone_node),
      .em_gone_gen       (em_gone_gen)
  );

  mg_window #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_window (
      .clk                (clk),
      .rst_n              (rst_n),
      .em_win_bind        (em_handshake),
      .em_win_bind_tag    (em_send_count),
      .em_win_bind_node   (em_out_node),
      .em_win_bind_gen    (em_out_gen),
      .em_win_bind_killed (em_out_killed || (em_out_mark && !le_kill_amend)),
      .em_win_bind_amended(em_out_amended || (em_out_mark && le_kill_amend)),
      .em_win_bind_gone   (em_out_gone || em_out_gone_hit),
      .em_rsp_valid       (em_rsp_valid),
      .em_rsp_tag         (em_rsp_data[RSP_TAG_LSB+:TAG_W]),
      .em_rsp_accept      (em_rsp_data[RSP_ACCEPT_BIT]),
      .em_rsp_handle      (em_rsp_data[RSP_HANDLE_LSB+:HANDLE_W]),
      .em_rsp_gen         (em_rsp_data[RSP_GEN_LSB+:GEN_W]),
      .em_evt_arriving    (em_evt_arriving),
      .em_evt_arrived     (em_evt_arrived),
      .fe_evt_settled     (fe_evt_settled),
      .le_fe_grant        (le_fe_grant),
      .fe_op_arrived      (fe_op_arrived),
      .au_hold            (au_hold),
      .em_win_abandon     (fe_snap_begin),
      .le_q_node          (le_q_node),
      .le_q_gen           (le_q_gen),
      .le_q_any_gen       (le_q_any_gen),
      .em_win_live        (em_win_live),
      .le_kill_valid      (le_kill_valid),
      .le_kill_node       (le_kill_node),
      .le_kill_gen        (le_kill_gen),
      .le_kill_amend      (le_kill_amend),
      .em_win_check_slot  (em_next_slot),
      .em_win_check_node  (em_next_node),
      .em_win_check_gen   (em_next_gen),
      .em_win_tag_busy    (em_win_tag_busy),
      .em_win_collide     (em_win_collide),
      .em_unlink_valid    (em_unlink_valid),
      .em_unlink_slot     (em_unlink_slot),
      .em_unlink_node     (em_unlink_node),
      .em_unlink_gen      (em_unlink_gen),
      .em_unlink_take     (em_grant_unlink),
      .em_unlink_take_slot(em_op_slot),
      .em_unlink_take_node(em_op_node),
      .em_unlink_take_gen (em_op_gen),
      .fe_reuse_node      (fe_reuse_node),
      .em_reuse_hit       (em_reuse_hit),
      .em_reuse_gen       (em_reuse_gen),
      .em_reuse_slot      (em_reuse_slot),
      .fe_reused          (fe_reused),
      .fe_reused_slot     (fe_reused_slot),
      .em_gone_valid      (em_gone_valid),
      .em_gone_node       (em_gone_node),
      .em_gone_gen        (em_gone_gen),
      .em_win_gone_node_s4(le_em_order_s4[NODE_AW-1:0]),
      .em_win_gone_gen_s4 (le_em_order_s4[GEN_W+NODE_AW-1:NODE_AW]),
      .em_win_gone_hit    (em_win_gone_hit),
      .em_win_accept      (em_win_accept),
      .em_win_stale       (em_win_stale),
      .em_win_protocol    (em_win_protocol),
      .em_win_level       (em_win_level),
      .em_win_held_count  (em_win_held_count),
      .em_win_pending     (em_win_pending)
  );

endmodule
