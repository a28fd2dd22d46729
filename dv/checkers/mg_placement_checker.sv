// Placement closed to the emitter's drained list, bound into mg_sweeper

// The emitter's gone check compares the S4 copy of a POP's order, so no LINK
// or MOVE may reach the list the emitter holds checked out. The list engine
// allows such a LINK on its own, and its unit bench issues them, so the rule
// is checked at the block, where placement keeps it.
// Assertions are disabled through rst_n, which the design uses as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_placement_checker (
    clk,
    rst_n,
    au_hold,
    le_iss_valid,
    le_iss_src,
    le_iss_code,
    le_iss_list,
    le_res_valid,
    le_res_src,
    le_res_code,
    le_res_status,
    move_valid_p2,
    move_code_p2,
    move_list_p2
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

  // The shared set is included whole and the checker reads only a part of it.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic au_hold;
  input logic le_iss_valid;
  input logic [SRC_W-1:0] le_iss_src;
  input logic [LOP_W-1:0] le_iss_code;
  input logic [LIST_W-1:0] le_iss_list;
  input logic le_res_valid;
  input logic [SRC_W-1:0] le_res_src;
  input logic [LOP_W-1:0] le_res_code;
  input logic [RES_W-1:0] le_res_status;
  input logic move_valid_p2;
  input logic [LOP_W-1:0] move_code_p2;
  input logic [LIST_W-1:0] move_list_p2;

  int unsigned cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles <= 0;
    else if (cycles < 2) cycles <= cycles + 1;
  end
  wire past2_valid = (cycles >= 2);

  // Drained list
  // The emitter holds its list from the CHECKOUT issue to the CHECKIN issue.
  // A failed CHECKOUT holds nothing. The fault raises au_hold in the same
  // cycle as the emitter's defer, which drops the drain without a CHECKIN,
  // so the hold ends it here too.
  wire emitter_checkout = le_iss_valid && le_iss_src == SRC_EM && le_iss_code == LOP_CHECKOUT;
  wire emitter_checkin = le_iss_valid && le_iss_src == SRC_EM && le_iss_code == LOP_CHECKIN;
  wire emitter_refused = le_res_valid && le_res_src == SRC_EM && le_res_code == LOP_CHECKOUT &&
    le_res_status != RES_OK;
  logic emitter_held;
  logic [LIST_W-1:0] emitter_list;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitter_held <= 1'b0;
      emitter_list <= '0;
    end else begin
      if (emitter_checkout) begin
        emitter_held <= 1'b1;
        emitter_list <= le_iss_list;
      end
      if (emitter_checkin || emitter_refused || au_hold) emitter_held <= 1'b0;
    end
  end

  a_no_link_into_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    emitter_held && le_iss_valid && le_iss_code == LOP_LINK |-> le_iss_list != emitter_list);

  // A MOVE finds its destination at S2, so it is held against the drained
  // list of its issue cycle.
  a_no_move_into_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    past2_valid && move_valid_p2 && move_code_p2 == LOP_MOVE && $past(
      emitter_held, 2
  ) |-> move_list_p2 != $past(
      emitter_list, 2
  ));

endmodule

bind mg_sweeper mg_placement_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_placement_checker (
    .clk          (clk),
    .rst_n        (sync_rst_n),
    .au_hold      (au_hold),
    .le_iss_valid (le_iss_valid),
    .le_iss_src   (le_iss_src),
    .le_iss_code  (le_iss_code),
    .le_iss_list  (le_iss_list),
    .le_res_valid (le_res_valid),
    .le_res_src   (le_res_src),
    .le_res_code  (le_res_code),
    .le_res_status(le_res_status),
    .move_valid_p2(u_list_engine.u_pipe.le_valid_s2),
    .move_code_p2 (u_list_engine.u_pipe.le_code_s2),
    .move_list_p2 (u_list_engine.u_pipe.le_entry_list_s2)
);
