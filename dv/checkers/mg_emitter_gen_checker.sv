// Kills against expiry requests, bound into every mg_emitter
// Assertions are disabled through rst_n, which the design uses as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_emitter_gen_checker (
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
    le_q_valid,
    le_q_any_gen,
    le_kill_valid,
    le_kill_node,
    le_kill_gen,
    au_hold,
    fe_snap_begin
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

  localparam RESULT_STAGE = 5;
  localparam ORDER_W = HANDLE_W + GEN_W;

  input clk;
  input rst_n;
  input m_exp_tvalid;
  input m_exp_tready;
  input [REQ_W-1:0] m_exp_tdata;
  input em_op_valid;
  input [LOP_W-1:0] em_op_code;
  input le_em_grant;
  input le_fe_grant;
  input le_res_valid;
  input [SRC_W-1:0] le_res_src;
  input [LOP_W-1:0] le_res_code;
  input [RES_W-1:0] le_res_status;
  input [NODE_AW-1:0] le_res_node;
  input [GEN_W-1:0] le_res_gen;
  input le_q_valid;
  input le_q_any_gen;
  input le_kill_valid;
  input [NODE_AW-1:0] le_kill_node;
  input [GEN_W-1:0] le_kill_gen;
  input au_hold;
  input fe_snap_begin;

  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // Requests and list engine events, keyed by (handle, generation)
  wire handshake = m_exp_tvalid && m_exp_tready;
  wire [ORDER_W-1:0] req_order = {
    m_exp_tdata[REQ_HANDLE_LSB+:HANDLE_W], m_exp_tdata[REQ_GEN_LSB+:GEN_W]
  };
  wire [ORDER_W-1:0] res_order = {HANDLE_W'(le_res_node), le_res_gen};
  wire [ORDER_W-1:0] kill_order = {HANDLE_W'(le_kill_node), le_kill_gen};

  wire em_result = le_res_valid && (le_res_src == SRC_EM);
  wire fe_result = le_res_valid && (le_res_src == SRC_FE);
  wire popped = em_result && (le_res_code == LOP_POP) && (le_res_status == RES_OK) &&
    !fe_snap_begin;

  logic tvalid_q;
  logic handshake_q;
  wire commit = m_exp_tvalid && (!tvalid_q || handshake_q);

  // Copies of each order popped since its last kill and not yet committed.
  // A LINK that drops a gone copy is not seen at these ports, so a count can
  // run high until the next kill of its order or the next snapshot.
  int unsigned waiting[bit [ORDER_W-1:0]];
  logic copy_waiting;

  always_comb copy_waiting = waiting.exists(req_order) && (waiting[req_order] != 0);

  // The table is updated with blocking assignments, because a commit and a
  // POP of one order can land on the same entry in one cycle.
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      handshake_q <= 1'b0;
      waiting.delete();
    end else begin
      tvalid_q <= m_exp_tvalid;
      handshake_q <= handshake;
      if (commit && copy_waiting) begin
        if (waiting[req_order] == 1) waiting.delete(req_order);
        else waiting[req_order] = waiting[req_order] - 1;
      end
      if (popped) waiting[res_order] = waiting.exists(res_order) ? waiting[res_order] + 1 : 1;
      if (le_kill_valid) waiting.delete(kill_order);
      if (fe_snap_begin) waiting.delete();
    end
  end
  /* verilator lint_on BLKSEQ */

  // A kill at P5 in the cycle before TVALID would rise or earlier stops the
  // request, and one from the cycle it rises on no longer does.
  no_retired_request :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) commit |-> copy_waiting);

  wire request_killed = le_kill_valid && (kill_order == req_order);

  committed_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    m_exp_tvalid && !m_exp_tready && request_killed |=> m_exp_tvalid && $stable(m_exp_tdata));

  // The list engine as the emitter proof assumes it
  logic [RESULT_STAGE:1] em_stage;
  logic [LOP_W-1:0] em_stage_code[1:RESULT_STAGE];
  logic [RESULT_STAGE:1] fe_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_stage <= '0;
      fe_stage <= '0;
    end else begin
      em_stage <= {em_stage[RESULT_STAGE-1:1], le_em_grant && em_op_valid};
      fe_stage <= {fe_stage[RESULT_STAGE-1:1], le_fe_grant};
    end
  end

  always_ff @(posedge clk) begin
    em_stage_code[1] <= em_op_code;
    for (int s = 2; s <= RESULT_STAGE; s++) em_stage_code[s] <= em_stage_code[s-1];
  end

  em_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    le_em_grant |-> em_op_valid && !au_hold && !le_fe_grant);

  em_result_at_p5 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    em_result == em_stage[RESULT_STAGE] &&
    (!em_result || le_res_code == em_stage_code[RESULT_STAGE]));

  fe_result_at_p5 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    fe_result == fe_stage[RESULT_STAGE]);

  kill_from_unlink :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    le_kill_valid |-> fe_result && le_res_code == LOP_UNLINK);

  lookup_from_frontend :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    le_q_valid |-> fe_result && le_q_any_gen == (le_res_code == LOP_LINK));

endmodule

bind mg_emitter mg_emitter_gen_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_emitter_gen_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_exp_tvalid (m_exp_tvalid),
    .m_exp_tready (m_exp_tready),
    .m_exp_tdata  (m_exp_tdata),
    .em_op_valid  (em_op_valid),
    .em_op_code   (em_op_code),
    .le_em_grant  (le_em_grant),
    .le_fe_grant  (le_fe_grant),
    .le_res_valid (le_res_valid),
    .le_res_src   (le_res_src),
    .le_res_code  (le_res_code),
    .le_res_status(le_res_status),
    .le_res_node  (le_res_node),
    .le_res_gen   (le_res_gen),
    .le_q_valid   (le_q_valid),
    .le_q_any_gen (le_q_any_gen),
    .le_kill_valid(le_kill_valid),
    .le_kill_node (le_kill_node),
    .le_kill_gen  (le_kill_gen),
    .au_hold      (au_hold),
    .fe_snap_begin(fe_snap_begin)
);
