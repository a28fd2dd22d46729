// Tick and cascade engine assertions
module mg_tick_checker (
    clk,
    rst_n,
    te_started,
    te_now_tick,
    te_cur,
    te_f0,
    te_f1,
    te_f2,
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
    te_withdraw,
    te_abandon,
    te_tick_target,
    te_close_take,
    te_close_hold,
    close_take_late,
    close_take_key,
    close_valid,
    close_entries,
    close_insert,
    close_pop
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

  localparam PAGE_W = TICK_W - PAGE_SHIFT;
  localparam SUPER_W = TICK_W - SUPER_SHIFT;
  localparam HYPER_W = TICK_W - HYPER_SHIFT;

  // Close queue sizes, as mg_close_queue derives them
  localparam CLOSE_MAX = POOL_SIZE - DATES;
  localparam CLOSE_T_W = WHEEL_BITS + 1;
  localparam CLOSE_E_W = CLOSE_T_W + LIST_W;

  input clk;
  input rst_n;
  input te_started;
  input [TICK_W-1:0] te_now_tick;
  input [TICK_W-1:0] te_cur;
  input [PAGE_W-1:0] te_f0;
  input [SUPER_W-1:0] te_f1;
  input [HYPER_W-1:0] te_f2;
  input te_op_valid;
  input [LOP_W-1:0] te_op_code;
  input [NODE_AW-1:0] te_op_node;
  input [LIST_W-1:0] te_op_list;
  input te_op_chain;
  input te_op_first;
  input te_op_chk;
  input [LIST_W-1:0] te_op_chk_lo;
  input [LIST_W-1:0] te_op_chk_hi;
  input le_te_grant;
  input te_withdraw;
  input te_abandon;
  input [TICK_W-1:0] te_tick_target;
  input te_close_take;
  input te_close_hold;
  input close_take_late;
  input [WHEEL_BITS-1:0] close_take_key;
  input [CLOSE_MAX-1:0] close_valid;
  // Only the list of the head entry is read.
  /* verilator lint_off UNUSEDSIGNAL */
  input [CLOSE_MAX*CLOSE_E_W-1:0] close_entries;
  /* verilator lint_on UNUSEDSIGNAL */
  input close_insert;
  input close_pop;

  reg past_valid;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  wire tick_grant = le_te_grant & te_op_valid & (te_op_code == LOP_TICK);
  wire [PAGE_W:0] cur_page_next = {1'b0, te_cur[TICK_W-1:PAGE_SHIFT]} + 1'b1;
  // Only the upper bits of the increments are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TICK_W:0] cur_plus = {1'b0, te_cur} + 1'b1;
  wire [PAGE_W:0] f0_plus = {1'b0, te_f0} + 1'b1;
  wire [SUPER_W:0] f1_plus = {1'b0, te_f1} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PAGE_W:0] f0_wanted = cur_plus[TICK_W:PAGE_SHIFT];
  wire [SUPER_W:0] f1_wanted = f0_plus[PAGE_W:L1_BITS];
  wire [HYPER_W:0] f2_wanted = f1_plus[SUPER_W:L2_BITS];
  wire [SUPER_W:0] f0_super_next = {1'b0, te_f0[PAGE_W-1:L1_BITS]} + 1'b1;
  wire [HYPER_W:0] f1_hyper_next = {1'b0, te_f1[SUPER_W-1:L2_BITS]} + 1'b1;
  localparam BUNDLE_W = LOP_W + NODE_AW + 3 * LIST_W + 3;
  wire [BUNDLE_W-1:0] bundle = {
    te_op_code,
    te_op_node,
    te_op_list,
    te_op_chain,
    te_op_first,
    te_op_chk,
    te_op_chk_lo,
    te_op_chk_hi
  };

  // Close queue head as it stands now, against cur
  wire push_grant = le_te_grant && te_op_valid && (te_op_code == LOP_PUSH);
  wire close_head_valid = close_valid[0];
  wire [CLOSE_T_W-1:0] close_tick = close_entries[LIST_W+:CLOSE_T_W];
  wire [LIST_W-1:0] close_list = close_entries[LIST_W-1:0];
  wire [CLOSE_T_W-1:0] close_behind = te_cur[CLOSE_T_W-1:0] - close_tick;
  wire close_due = close_head_valid & ~close_behind[CLOSE_T_W-1];

  // Every entry from cur, and each no earlier than the one in front of it
  wire [CLOSE_MAX-1:0] close_from_cur;
  wire [CLOSE_MAX-1:0] close_in_order;
  genvar index;
  generate
    for (index = 0; index < CLOSE_MAX; index = index + 1) begin : g_close
      wire [CLOSE_T_W-1:0] tick = close_entries[index*CLOSE_E_W+LIST_W+:CLOSE_T_W];
      wire [CLOSE_T_W-1:0] ahead = tick - te_cur[CLOSE_T_W-1:0];
      assign close_from_cur[index] = !close_valid[index] || !ahead[CLOSE_T_W-1];
      if (index == 0) begin : g_head
        assign close_in_order[index] = 1'b1;
      end else begin : g_rest
        wire [CLOSE_T_W-1:0] front = close_entries[(index-1)*CLOSE_E_W+LIST_W+:CLOSE_T_W];
        wire [CLOSE_T_W-1:0] after = tick - front;
        assign close_in_order[index] = !close_valid[index] ||
            (close_valid[index-1] && !after[CLOSE_T_W-1]);
      end
    end
  endgenerate

  // The properties sample rst_n through disable iff, which is the usual
  // use of an asynchronous reset in a checker.
  /* verilator lint_off SYNCASYNCNET */

  // Wheel position
  cur_within_now :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      te_started
  ) && (te_cur != $past(
      te_cur
  )) |-> te_cur <= $past(
      te_now_tick
  ));

  cur_moves_on_tick :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      te_started
  ) && (te_cur != $past(
      te_cur
  )) |-> $past(
      tick_grant
  ));

  tick_within_now :
  assert property (@(posedge clk) disable iff (!rst_n) tick_grant |-> te_tick_target <= te_now_tick);

  cur_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      te_started
  ) |-> te_cur >= $past(
      te_cur
  ));

  // Frontiers
  f0_no_alias :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, te_f0} <= cur_page_next);

  f0_covers_cur :
  assert property (@(posedge clk) disable iff (!rst_n) te_f0 >= te_cur[TICK_W-1:PAGE_SHIFT]);

  f1_no_alias :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, te_f1} <= f0_super_next);

  f2_no_alias :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, te_f2} <= f1_hyper_next);

  // A frontier moves only to the group that the one below it needs next
  f0_moves_to_cur_page :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      te_started
  ) && (te_f0 != $past(
      te_f0
  )) |-> {1'b0, te_f0} == f0_wanted);

  f1_moves_to_f0_group :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      te_started
  ) && (te_f1 != $past(
      te_f1
  )) |-> {1'b0, te_f1} == $past(
      f1_wanted
  ));

  f2_moves_to_f1_group :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      te_started
  ) && (te_f2 != $past(
      te_f2
  )) |-> {1'b0, te_f2} == $past(
      f2_wanted
  ));

  frontiers_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      te_started
  ) |-> (te_f0 >= $past(
      te_f0
  )) && (te_f1 >= $past(
      te_f1
  )) && (te_f2 >= $past(
      te_f2
  )));

  // Operation handshake
  op_held :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      te_op_valid && !le_te_grant && !te_withdraw && !te_abandon
  ) |-> (te_op_valid || (te_close_take && te_op_code == LOP_TICK)) && (bundle == $past(
      bundle
  )));

  grant_only_offered :
  assert property (@(posedge clk) disable iff (!rst_n) le_te_grant |-> te_op_valid);

  // Close queue
  close_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) close_insert && !close_pop |->
      !close_valid[CLOSE_MAX-1]);

  close_pop_of_entry :
  assert property (@(posedge clk) disable iff (!rst_n) close_pop |-> close_head_valid);

  close_take_alone :
  assert property (@(posedge clk) disable iff (!rst_n) te_close_take |-> !close_insert);

  close_held_while_inserting :
  assert property (@(posedge clk) disable iff (!rst_n) close_insert |-> te_close_hold);

  close_push_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) push_grant |-> close_due);

  close_push_of_head :
  assert property (@(posedge clk) disable iff (!rst_n) push_grant |-> te_op_list == close_list);

  close_tick_ahead_of_cur :
  assert property (@(posedge clk) disable iff (!rst_n) te_close_take && !close_take_late |->
      close_take_key != te_cur[WHEEL_BITS-1:0]);

  close_cur_held_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      close_due
  ) |-> te_cur == $past(
      te_cur
  ));

  close_entries_from_cur :
  assert property (@(posedge clk) disable iff (!rst_n) close_from_cur == {CLOSE_MAX{1'b1}});

  close_entries_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) close_in_order == {CLOSE_MAX{1'b1}});

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mg_tick_engine mg_tick_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_tick_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .te_started      (te_started),
    .te_now_tick     (te_now_tick),
    .te_cur          (te_cur),
    .te_f0           (te_f0),
    .te_f1           (te_f1),
    .te_f2           (te_f2),
    .te_op_valid     (te_op_valid),
    .te_op_code      (te_op_code),
    .te_op_node      (te_op_node),
    .te_op_list      (te_op_list),
    .te_op_chain     (te_op_chain),
    .te_op_first     (te_op_first),
    .te_op_chk       (te_op_chk),
    .te_op_chk_lo    (te_op_chk_lo),
    .te_op_chk_hi    (te_op_chk_hi),
    .le_te_grant     (le_te_grant),
    .te_withdraw     (te_withdraw),
    .te_abandon      (te_abandon),
    .te_tick_target  (te_tick_target),
    .te_close_take   (te_close_take),
    .te_close_hold   (te_close_hold),
    .close_take_late (u_close_queue.te_take_late),
    .close_take_key  (u_close_queue.te_iss_key_q),
    .close_valid     (u_close_queue.te_valid),
    .close_entries   (u_close_queue.te_entries),
    .close_insert    (u_close_queue.te_insert_q),
    .close_pop       (u_close_queue.te_push_grant)
);

