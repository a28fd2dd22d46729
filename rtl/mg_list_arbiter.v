// List operation arbiter.
// We grant at most one requestor per cycle, in the same cycle as its request,
// and the granted operation issues at S0. The pair lock, the audit hold, the
// placement bubble and the range check are applied first, then the
// first-expiry path, the urgent front end and the front end and background
// alternation. Under the audit hold only CLOSE, ROLL, the audit unit's own
// operations and the LINK half of a pair begun before it are granted.
module mg_list_arbiter (
    clk,
    rst_n,
    fe_op_valid,
    fe_op_code,
    fe_op_pair,
    fe_urgent,
    fe_near_full,
    te_op_valid,
    te_op_code,
    te_op_first,
    te_op_chk,
    em_op_valid,
    em_op_first,
    au_op_valid,
    au_op_guard,
    au_hold,
    le_sb_hit,
    le_casc_empty,
    le_fe_grant,
    le_te_grant,
    le_em_grant,
    le_au_grant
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

  input fe_op_valid;
  input [LOP_W-1:0] fe_op_code;
  input fe_op_pair;
  input fe_urgent;
  input fe_near_full;
  input te_op_valid;
  input [LOP_W-1:0] te_op_code;
  input te_op_first;
  input te_op_chk;
  input em_op_valid;
  input em_op_first;
  input au_op_valid;
  input au_op_guard;
  input au_hold;
  input le_sb_hit;
  input le_casc_empty;
  output reg le_fe_grant;
  output reg le_te_grant;
  output reg le_em_grant;
  output reg le_au_grant;

  reg le_pair_lock;
  reg le_bubble;
  reg le_fe_last;

  // Eligible requestors
  wire le_fe_ready = fe_op_valid & ~le_bubble;
  wire le_te_ready = te_op_valid & ~(te_op_chk & le_sb_hit) &
    ~((te_op_code == LOP_CHECKIN) & ~le_casc_empty);
  wire le_em_ready = em_op_valid;
  wire le_au_ready = au_op_valid;
  wire le_first_ready = (le_te_ready & te_op_first) | (le_em_ready & em_op_first);
  // Outside the hold the audit unit asks only for scrubber steps. A step
  // that has waited long enough is guarded and counts as background work
  // ahead of the emitter. Any other step takes a slot that nobody wants.
  wire le_au_guarded = au_op_valid & au_op_guard;
  wire le_background_ready = le_em_ready | le_te_ready | le_au_guarded;

  // CLOSE and ROLL change only the session state, so they go ahead in every
  // audit state, the clear pass included.
  wire le_fe_session_op = (fe_op_code == LOP_CLOSE) | (fe_op_code == LOP_ROLL);

  // Grant selection
  // The LINK half of a pair goes ahead of the audit hold. A fault result in
  // the cycle of the UNLINK grant raises the hold behind the first half, and
  // a LINK held there would keep SNAP_BEGIN from the op register for good.
  always @(*) begin
    le_fe_grant = 1'b0;
    le_te_grant = 1'b0;
    le_em_grant = 1'b0;
    le_au_grant = 1'b0;
    if (le_pair_lock) begin
      le_fe_grant = fe_op_valid;
    end else if (au_hold) begin
      le_fe_grant = le_fe_ready & le_fe_session_op;
      le_au_grant = le_au_ready & ~(le_fe_ready & le_fe_session_op);
    end else if (le_first_ready & ~fe_near_full) begin
      le_em_grant = le_em_ready & em_op_first;
      le_te_grant = ~(le_em_ready & em_op_first);
    end else if (le_fe_ready & (fe_urgent | ~(le_fe_last & le_background_ready))) begin
      le_fe_grant = 1'b1;
    end else if (le_au_guarded) begin
      le_au_grant = 1'b1;
    end else if (le_em_ready) begin
      le_em_grant = 1'b1;
    end else if (le_te_ready) begin
      le_te_grant = 1'b1;
    end else begin
      le_au_grant = le_au_ready;
    end
  end

  // Operations that move a placement boundary
  wire le_te_moves_placement = (te_op_code == LOP_TICK) | (te_op_code == LOP_ADVANCE) |
    (te_op_code == LOP_CHECKIN);
  wire le_fe_moves_placement = le_fe_session_op;

  // Lock, bubble and alternation state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      le_pair_lock <= 1'b0;
      le_bubble <= 1'b0;
      le_fe_last <= 1'b0;
    end else begin
      if (le_fe_grant) begin
        le_pair_lock <= fe_op_pair;
      end
      le_bubble  <= (le_te_grant & le_te_moves_placement) | (le_fe_grant & le_fe_moves_placement);
      le_fe_last <= le_fe_grant;
    end
  end

endmodule
