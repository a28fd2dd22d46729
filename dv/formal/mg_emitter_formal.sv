// Formal checker of kills against expiry requests, bound into mg_emitter
module mg_emitter_formal #(
    parameter NODE_AW   = 16,
    parameter L0_BITS   = 8,
    parameter L1_BITS   = 6,
    parameter L2_BITS   = 6,
    parameter L3_BITS   = 6,
    parameter POOL_BITS = 6,
    parameter SESS_BITS = 3,
    parameter DATE_BITS = 5,
    parameter WIN_BITS  = 5
) (
    clk,
    rst_n,
    m_exp_tvalid,
    m_exp_tready,
    m_exp_tdata,
    em_op_valid,
    em_op_code,
    le_em_grant,
    le_fe_grant,
    le_res_valid,
    le_res_src,
    le_res_code,
    le_res_status,
    le_res_node,
    le_res_gen,
    le_em_order_s4,
    le_q_valid,
    le_q_any_gen,
    le_kill_valid,
    le_kill_node,
    le_kill_gen,
    le_kill_amend,
    au_hold,
    fe_snap_begin
);
  `include "mg_defs.vh"

  localparam PF_AW = $clog2(PREFETCH_DEPTH);
  localparam PF_CREDITS = PREFETCH_DEPTH + 1;
  localparam RESULT_STAGE = 5;
  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] WAIT_MAX = '1;

  input logic clk;
  input logic rst_n;
  input logic m_exp_tvalid;
  input logic m_exp_tready;
  input logic [REQ_W-1:0] m_exp_tdata;
  input logic em_op_valid;
  input logic [LOP_W-1:0] em_op_code;
  input logic le_em_grant;
  input logic le_fe_grant;
  input logic le_res_valid;
  input logic [SRC_W-1:0] le_res_src;
  input logic [LOP_W-1:0] le_res_code;
  input logic [RES_W-1:0] le_res_status;
  input logic [NODE_AW-1:0] le_res_node;
  input logic [GEN_W-1:0] le_res_gen;
  input logic [GEN_W+NODE_AW-1:0] le_em_order_s4;
  input logic le_q_valid;
  input logic le_q_any_gen;
  input logic le_kill_valid;
  input logic [NODE_AW-1:0] le_kill_node;
  input logic [GEN_W-1:0] le_kill_gen;
  input logic le_kill_amend;
  input logic au_hold;
  input logic fe_snap_begin;

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  // Operations granted one to five cycles ago, stage 5 at P5
  logic [RESULT_STAGE:1] em_stage;
  logic [LOP_W-1:0] em_stage_code[1:RESULT_STAGE];
  logic [RESULT_STAGE:1] fe_stage;

  wire em_granted = le_em_grant && em_op_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_stage <= '0;
      fe_stage <= '0;
    end else begin
      em_stage <= {em_stage[RESULT_STAGE-1:1], em_granted};
      fe_stage <= {fe_stage[RESULT_STAGE-1:1], le_fe_grant};
    end
  end

  always_ff @(posedge clk) begin
    em_stage_code[1] <= em_op_code;
    for (int s = 2; s <= RESULT_STAGE; s++) em_stage_code[s] <= em_stage_code[s-1];
  end

  wire em_result = le_res_valid && le_res_src == SRC_EM;
  wire fe_result = le_res_valid && le_res_src == SRC_FE;

  logic [GEN_W+NODE_AW-1:0] order_p5;

  always_ff @(posedge clk) order_p5 <= le_em_order_s4;

  wire pop_ok = em_result && le_res_code == LOP_POP && le_res_status == RES_OK;

  // Environment
  always_comb begin
    // reset in the first cycle
    if (!past_valid) assume (!rst_n);
    // the arbiter grants only a waiting operation, never in the hold, and
    // one source per cycle
    assume (!le_em_grant || (em_op_valid && !au_hold));
    assume (!(le_em_grant && le_fe_grant));
    // the pipeline never stalls, so every operation answers at P5, five
    // cycles after its grant, with its own code
    assume (em_result == em_stage[RESULT_STAGE]);
    assume (!em_result || le_res_code == em_stage_code[RESULT_STAGE]);
    assume (fe_result == fe_stage[RESULT_STAGE]);
    // a kill is the release of a front-end UNLINK that finds its node
    // POPPED, and the lookup comes from a front-end operation at P5
    assume (!le_kill_valid || (fe_result && le_res_code == LOP_UNLINK));
    assume (!le_q_valid || fe_result);
    assume (!le_q_valid || le_q_any_gen == (le_res_code == LOP_LINK));
    // a POP that succeeds reports the node and generation it showed at P4
    assume (!past_valid || !pop_ok || {le_res_gen, le_res_node} == order_p5);
  end

  // Watched order. The registers have no reset or initial value, so the
  // solver picks the order in the first step and it stays.
  logic [NODE_AW-1:0] watch_node;
  logic [GEN_W-1:0] watch_gen;

  always_ff @(posedge clk) begin
    watch_node <= watch_node;
    watch_gen  <= watch_gen;
  end

  wire handshake = m_exp_tvalid && m_exp_tready;
  wire [HANDLE_W-1:0] req_handle = m_exp_tdata[REQ_HANDLE_LSB+:HANDLE_W];
  wire [GEN_W-1:0] req_gen = m_exp_tdata[REQ_GEN_LSB+:GEN_W];
  wire req_watched = req_handle == HANDLE_W'(watch_node) && req_gen == watch_gen;

  wire watch_popped = em_result && le_res_code == LOP_POP && le_res_status == RES_OK &&
    !fe_snap_begin && le_res_node == watch_node && le_res_gen == watch_gen;
  wire watch_killed = le_kill_valid && le_kill_node == watch_node && le_kill_gen == watch_gen;
  wire request_killed = le_kill_valid && HANDLE_W'(le_kill_node) == req_handle &&
    le_kill_gen == req_gen;

  // A request is committed in the cycle its TVALID rises, or at once after a
  // handshake.
  logic tvalid_q;
  logic handshake_q;
  wire commit = m_exp_tvalid && (!tvalid_q || handshake_q);
  wire watch_commit = commit && req_watched;

  // Copies of the watched order popped since its last kill and not yet
  // committed. The count saturates, because a LINK that drops a gone copy
  // is not seen here, and it can only run high.
  logic [WAIT_W-1:0] waiting;
  wire [WAIT_W:0] waiting_next = waiting - (watch_commit && waiting != 0) + watch_popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      handshake_q <= 1'b0;
      waiting <= '0;
    end else begin
      tvalid_q <= m_exp_tvalid;
      handshake_q <= handshake;
      if (watch_killed || fe_snap_begin) waiting <= '0;
      else if (waiting_next > WAIT_MAX) waiting <= WAIT_MAX;
      else waiting <= waiting_next[WAIT_W-1:0];
    end
  end

  wire checked = past_valid && rst_n;

  // Requests against kills
  a_no_retired_request :
  assert property (@(posedge clk) !checked || !watch_commit || waiting != 0);

  a_committed_kept :
  assert property (@(posedge clk) !checked || !$past(rst_n) ||
    !$past(m_exp_tvalid && !m_exp_tready && request_killed) ||
    (m_exp_tvalid && m_exp_tdata == $past(m_exp_tdata)));

  // Uncommitted copies of the watched order in the prefetch queue and the
  // request register
  wire [PF_AW-1:0] pf_rd = mg_emitter.u_prefetch.em_pf_rd;
  wire [PF_AW:0] pf_used = mg_emitter.u_prefetch.em_pf_used;
  wire out_waiting = mg_emitter.em_out_full && !m_exp_tvalid;
  logic [WAIT_W:0] held_copies;
  logic pf_in_range;

  always_comb begin
    held_copies = (WAIT_W + 1)'(out_waiting && mg_emitter.em_out_node == watch_node &&
                                mg_emitter.em_out_gen == watch_gen);
    pf_in_range = 1'b1;
    for (int i = 0; i < PREFETCH_DEPTH; i++) begin
      if (mg_emitter.u_prefetch.em_pf_valid[i] &&
          mg_emitter.u_prefetch.em_pf_node[i] == watch_node &&
          mg_emitter.u_prefetch.em_pf_gen[i] == watch_gen)
        held_copies = held_copies + 1'b1;
      if (mg_emitter.u_prefetch.em_pf_valid[i] && !((PF_AW + 1)'(PF_AW'(i - pf_rd)) < pf_used))
        pf_in_range = 1'b0;
    end
  end

  // POPs on their way to P5 against the drain's count
  logic [2:0] pops_in_stages;

  always_comb begin
    pops_in_stages = '0;
    for (int s = 1; s <= RESULT_STAGE; s++)
      pops_in_stages = pops_in_stages + (em_stage[s] && em_stage_code[s] == LOP_POP);
  end

  wire op_pop = em_op_valid && em_op_code == LOP_POP;
  wire [PF_AW+2:0] reserved = pf_used + mg_emitter.em_out_full + mg_emitter.u_drain.em_pop_flight +
    op_pop;

  // Hidden state held by the emitter and the tracker
  a_copies_tied :
  assert property (@(posedge clk) !checked || held_copies + watch_commit <= waiting);
  a_out_unmarked :
  assert property (@(posedge clk) !checked || !out_waiting ||
    (!mg_emitter.em_out_killed && !mg_emitter.em_out_amended));
  a_valid_full :
  assert property (@(posedge clk) !checked || !m_exp_tvalid || mg_emitter.em_out_full);
  a_pf_pointers :
  assert property (@(posedge clk) !checked || (pf_used <= PREFETCH_DEPTH &&
    mg_emitter.u_prefetch.em_pf_wr == PF_AW'(pf_rd + pf_used)));
  a_pf_in_range :
  assert property (@(posedge clk) !checked || pf_in_range);
  a_flight_tied :
  assert property (@(posedge clk) !checked ||
    mg_emitter.u_drain.em_pop_flight == pops_in_stages);
  a_credits :
  assert property (@(posedge clk) !checked || reserved <= PF_CREDITS);

  // Reachability
  wire out_watched = mg_emitter.em_out_node == watch_node && mg_emitter.em_out_gen == watch_gen;
  wire head_watched = mg_emitter.em_pf_head_node == watch_node &&
    mg_emitter.em_pf_head_gen == watch_gen;
  wire rise_stopped = watch_killed && mg_emitter.em_may_rise &&
    (mg_emitter.em_out_load ? head_watched : out_watched);
  logic kept_after_kill;
  logic committed_before;
  logic amended_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_after_kill  <= 1'b0;
      committed_before <= 1'b0;
      amended_before   <= 1'b0;
    end else begin
      if (handshake) kept_after_kill <= 1'b0;
      if (watch_killed && m_exp_tvalid && !handshake && req_watched) kept_after_kill <= 1'b1;
      if (watch_commit) committed_before <= 1'b1;
      if (watch_killed && le_kill_amend && committed_before) amended_before <= 1'b1;
    end
  end

  c_request :
  cover property (@(posedge clk) checked && watch_commit);
  c_kill_stops_rise :
  cover property (@(posedge clk) checked && rise_stopped);
  c_kill_in_commit_cycle :
  cover property (@(posedge clk) checked && watch_commit && watch_killed);
  c_killed_request_sent :
  cover property (@(posedge clk) checked && kept_after_kill && handshake);
  c_request_after_amend :
  cover property (@(posedge clk) checked && watch_commit && amended_before);

endmodule

bind mg_emitter mg_emitter_formal #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_emitter_formal (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_exp_tvalid  (m_exp_tvalid),
    .m_exp_tready  (m_exp_tready),
    .m_exp_tdata   (m_exp_tdata),
    .em_op_valid   (em_op_valid),
    .em_op_code    (em_op_code),
    .le_em_grant   (le_em_grant),
    .le_fe_grant   (le_fe_grant),
    .le_res_valid  (le_res_valid),
    .le_res_src    (le_res_src),
    .le_res_code   (le_res_code),
    .le_res_status (le_res_status),
    .le_res_node   (le_res_node),
    .le_res_gen    (le_res_gen),
    .le_em_order_s4(le_em_order_s4),
    .le_q_valid    (le_q_valid),
    .le_q_any_gen  (le_q_any_gen),
    .le_kill_valid (le_kill_valid),
    .le_kill_node  (le_kill_node),
    .le_kill_gen   (le_kill_gen),
    .le_kill_amend (le_kill_amend),
    .au_hold       (au_hold),
    .fe_snap_begin (fe_snap_begin)
);
