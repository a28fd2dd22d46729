// Expiry emitter assertions, bound into every mg_emitter
// Assertions are disabled through rst_n, which the design uses as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_emitter_checker (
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
    le_q_valid,
    em_win_open,
    em_win_pending,
    em_win_reuse_hit,
    em_op_valid,
    em_op_code,
    em_op_node,
    em_op_gen,
    em_op_list,
    em_op_chain,
    em_op_first,
    le_em_grant,
    au_hold,
    fe_snap_begin,
    le_due_push,
    em_due_pop,
    em_due_front,
    em_due_level,
    em_due_held,
    em_due_retire,
    em_checkout_done,
    em_pf_write,
    em_pf_remove,
    em_pf_used,
    em_win_level,
    le_res_valid,
    le_res_src,
    le_res_code,
    le_res_status,
    le_res_node,
    le_res_gen,
    le_em_order_s4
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

  input clk;
  input rst_n;
  input m_exp_tvalid;
  input m_exp_tready;
  input [REQ_W-1:0] m_exp_tdata;
  input m_exp_tlast;
  input s_rsp_tvalid;
  input s_rsp_tready;
  input [RSP_W-1:0] s_rsp_tdata;
  input s_evt_tvalid;
  input s_evt_tready;
  input s_evt_tlast;
  input fe_evt_settled;
  input le_fe_grant;
  input le_q_valid;
  input [WINDOW-1:0] em_win_open;
  input [EVT_COUNT_W-1:0] em_win_pending;
  input [WINDOW-1:0] em_win_reuse_hit;
  input em_op_valid;
  input [LOP_W-1:0] em_op_code;
  input [NODE_AW-1:0] em_op_node;
  input [GEN_W-1:0] em_op_gen;
  input [LIST_W-1:0] em_op_list;
  input em_op_chain;
  input em_op_first;
  input le_em_grant;
  input au_hold;
  input fe_snap_begin;
  input le_due_push;
  input em_due_pop;
  input em_due_front;
  input [DUE_AW:0] em_due_level;
  input [DUE_AW:0] em_due_held;
  input em_due_retire;
  input em_checkout_done;
  input em_pf_write;
  input em_pf_remove;
  input [PF_AW:0] em_pf_used;
  input [WIN_BITS:0] em_win_level;
  input le_res_valid;
  input [SRC_W-1:0] le_res_src;
  input [LOP_W-1:0] le_res_code;
  input [RES_W-1:0] le_res_status;
  input [NODE_AW-1:0] le_res_node;
  input [GEN_W-1:0] le_res_gen;
  input [GEN_W+NODE_AW-1:0] le_em_order_s4;

  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // Request stream
  wire handshake = m_exp_tvalid && m_exp_tready;
  wire [TAG_W-1:0] req_tag = m_exp_tdata[REQ_TAG_LSB+:TAG_W];
  wire [HANDLE_W-1:0] req_handle = m_exp_tdata[REQ_HANDLE_LSB+:HANDLE_W];
  wire [GEN_W-1:0] req_gen = m_exp_tdata[REQ_GEN_LSB+:GEN_W];

  exp_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) past_valid && $past(
      m_exp_tvalid && !m_exp_tready
  ) |-> m_exp_tvalid && $stable(
      m_exp_tdata
  ));

  exp_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) m_exp_tlast);

  rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) past_valid |-> s_rsp_tready);

  // Event arrivals and settles, counted without wrapping
  int unsigned arrivals;
  int unsigned arrivals_q;
  int unsigned settles;
  int unsigned settles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrivals <= 0;
      arrivals_q <= 0;
      settles <= 0;
      settles_q <= 0;
    end else begin
      if (s_evt_tvalid && s_evt_tready && s_evt_tlast) arrivals <= arrivals + 1;
      if (fe_evt_settled) settles <= settles + 1;
      settles_q  <= settles;
      arrivals_q <= arrivals;
    end
  end

  settle_after_arrival :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) settles <= arrivals);

  events_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    arrivals - settles < (1 << (EVT_COUNT_W - 1)) &&
    EVT_COUNT_W'(arrivals_q - settles) == em_win_pending);

  // Our own view of the outstanding tags, with the reply registered before
  // it is applied exactly as in the emitter. A stale-reject holds its tag
  // until the emitter closes the entry, which it may do only once every event
  // up to the reply's cycle has settled.
  logic [TAG_W-1:0] sent;
  logic [TAGS-1:0] open;
  logic [TAGS-1:0] held;
  int unsigned held_target[TAGS];
  logic [HANDLE_W-1:0] open_handle[TAGS];
  logic [GEN_W-1:0] open_gen[TAGS];
  logic rsp_valid;
  logic [TAG_W-1:0] rsp_tag;
  logic rsp_accept;
  logic [HANDLE_W-1:0] rsp_handle;
  logic [GEN_W-1:0] rsp_gen;
  logic [TAG_W:0] open_count;
  // The results the properties read over the tag records are public, so that
  // the simulator samples them and not a copy of every array behind them.
  logic open_dup /* verilator public_flat_rd */;
  logic [TAGS-1:0] held_closed;
  logic held_early /* verilator public_flat_rd */;
  logic held_ready;
  int unsigned ready_cycles;

  wire rsp_match = rsp_valid && open[rsp_tag] && !held[rsp_tag] &&
    (open_handle[rsp_tag] == rsp_handle) && (open_gen[rsp_tag] == rsp_gen);

  always_comb begin
    held_early = 1'b0;
    held_ready = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      held_closed[t] = held[t] && !em_win_open[t%WINDOW];
      held_early = held_early || (held_closed[t] && settles_q < held_target[t]);
      held_ready = held_ready || (held[t] && !held_closed[t] && settles >= held_target[t]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent <= '0;
      open <= '0;
      held <= '0;
      rsp_valid <= 1'b0;
      ready_cycles <= 0;
    end else begin
      rsp_valid <= s_rsp_tvalid && s_rsp_tready;
      open <= open & ~held_closed;
      held <= held & ~held_closed;
      if (rsp_match && rsp_accept) begin
        open[rsp_tag] <= 1'b0;
      end
      if (rsp_match && !rsp_accept) begin
        held[rsp_tag] <= 1'b1;
        held_target[rsp_tag] <= arrivals;
      end
      ready_cycles <= (held_ready && held_closed == '0) ? ready_cycles + 1 : 0;
      if (fe_snap_begin) begin
        open <= '0;
        held <= '0;
      end
      if (handshake) begin
        sent <= sent + 1'b1;
        open[req_tag] <= 1'b1;
        open_handle[req_tag] <= req_handle;
        open_gen[req_tag] <= req_gen;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_rsp_tvalid && s_rsp_tready) begin
      rsp_tag <= s_rsp_tdata[RSP_TAG_LSB+:TAG_W];
      rsp_accept <= s_rsp_tdata[RSP_ACCEPT_BIT];
      rsp_handle <= s_rsp_tdata[RSP_HANDLE_LSB+:HANDLE_W];
      rsp_gen <= s_rsp_tdata[RSP_GEN_LSB+:GEN_W];
    end
  end

  always_comb begin
    open_count = '0;
    open_dup   = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      open_count = open_count + (TAG_W + 1)'(open[t] && !held_closed[t]);
      open_dup = open_dup || (open[t] && !held_closed[t] && (open_handle[t] == req_handle) &&
        (open_gen[t] == req_gen));
    end
  end

  tag_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) handshake |-> req_tag == sent);

  tag_not_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) m_exp_tvalid |-> !open[req_tag] || held_closed[req_tag]);

  order_not_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) m_exp_tvalid |-> !open_dup);

  // The emitter's in-flight count and ours must agree every cycle
  in_flight_tied :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) (TAG_W + 1)'(em_win_level) == open_count);

  stale_reject_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !held_early);

  // The held stale-rejects leave one per cycle, so none waits longer than
  // the window once its events have settled
  stale_reject_not_late :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) ready_cycles <= WINDOW + 2);

  window_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) em_win_level <= WINDOW);

  // Due queue
  // Checked-out lists keep their entries until they retire, so the bound is
  // on every list that has not retired.
  due_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    !(em_due_held == DUE_DEPTH && (le_due_push || em_due_front) && !em_due_retire));

  due_waiting_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) em_due_level <= em_due_held);

  due_front_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) em_due_front |-> au_hold);

  due_no_retire_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) au_hold |-> !em_due_retire);

  // A hold rewinds every checked-out list onto the queue
  due_rewound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) past_valid && $past(
      au_hold
  ) |-> em_due_level == em_due_held);

  due_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    !(em_due_pop && em_due_level == 0 && !le_due_push));

  due_one_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !(em_due_pop && em_due_front));

  // Prefetch queue
  prefetch_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    !(em_pf_write && em_pf_used == PREFETCH_DEPTH && !em_pf_remove));

  prefetch_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !(em_pf_remove && em_pf_used == 0));

  prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) em_pf_used <= PREFETCH_DEPTH);

  // List operations
  wire op_granted = em_op_valid && le_em_grant;
  wire pop_granted = op_granted && (em_op_code == LOP_POP);

  op_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) past_valid && $past(
      em_op_valid && !le_em_grant && !au_hold
  ) |-> em_op_valid && $stable(
      {em_op_code, em_op_node, em_op_gen, em_op_list, em_op_chain, em_op_first}
  ));

  // The first POP is loaded straight from the CHECKOUT result, into an
  // operation register that nothing else may hold then
  first_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) em_checkout_done |-> !em_op_valid);

  pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) past_valid && $past(
      pop_granted
  ) |-> !pop_granted);

  no_grant_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) au_hold |-> !le_em_grant);

  no_new_request_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) past_valid && au_hold && $past(
      au_hold
  ) && m_exp_tvalid |-> $past(
      m_exp_tvalid
  ));

  // The window follows each front-end grant down the list pipeline by its
  // fixed depth, so every liveness lookup at S5 comes from a grant five
  // cycles earlier.
  logic [4:0] fe_grant_stage;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_grant_stage <= '0;
    else fe_grant_stage <= {fe_grant_stage[3:0], le_fe_grant};
  end
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) le_q_valid |-> fe_grant_stage[4]);

  // The window's gone check of a POP is compared at S4, so a POP that
  // succeeds must report the node and generation it showed there.
  logic [GEN_W+NODE_AW-1:0] order_s5;

  always_ff @(posedge clk) order_s5 <= le_em_order_s4;

  wire pop_ok = le_res_valid && le_res_src == SRC_EM && le_res_code == LOP_POP &&
    le_res_status == RES_OK;

  pop_order_from_s4 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    pop_ok |-> {le_res_gen, le_res_node} == order_s5);

  // The reuse lookup selects its generation and slot with an OR, so at most
  // one entry waiting for its UNLINK and not yet reused holds a handle.
  reuse_lookup_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $onehot0(em_win_reuse_hit));

endmodule

bind mg_emitter mg_emitter_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_emitter_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_exp_tvalid    (m_exp_tvalid),
    .m_exp_tready    (m_exp_tready),
    .m_exp_tdata     (m_exp_tdata),
    .m_exp_tlast     (m_exp_tlast),
    .s_rsp_tvalid    (s_rsp_tvalid),
    .s_rsp_tready    (s_rsp_tready),
    .s_rsp_tdata     (s_rsp_tdata),
    .s_evt_tvalid    (s_evt_tvalid),
    .s_evt_tready    (s_evt_tready),
    .s_evt_tlast     (s_evt_tlast),
    .fe_evt_settled  (fe_evt_settled),
    .le_fe_grant     (le_fe_grant),
    .le_q_valid      (le_q_valid),
    .em_win_open     (u_window.em_win_open),
    .em_win_pending  (em_win_pending),
    .em_win_reuse_hit(u_window.em_win_reuse_hit),
    .em_op_valid     (em_op_valid),
    .em_op_code      (em_op_code),
    .em_op_node      (em_op_node),
    .em_op_gen       (em_op_gen),
    .em_op_list      (em_op_list),
    .em_op_chain     (em_op_chain),
    .em_op_first     (em_op_first),
    .le_em_grant     (le_em_grant),
    .au_hold         (au_hold),
    .fe_snap_begin   (fe_snap_begin),
    .le_due_push     (le_due_push),
    .em_due_pop      (em_due_pop),
    .em_due_front    (em_due_front),
    .em_due_level    (em_due_level),
    .em_due_held     (em_due_held),
    .em_due_retire   (em_due_retire),
    .em_checkout_done(u_drain.em_checkout_done),
    .em_pf_write     (em_pf_write),
    .em_pf_remove    (em_pf_remove),
    .em_pf_used      (em_pf_used),
    .em_win_level    (em_win_level),
    .le_res_valid    (le_res_valid),
    .le_res_src      (le_res_src),
    .le_res_code     (le_res_code),
    .le_res_status   (le_res_status),
    .le_res_node     (le_res_node),
    .le_res_gen      (le_res_gen),
    .le_em_order_s4  (le_em_order_s4)
);
