// Close queue of the tick engine.
// We keep every issued CLOSE with its bucket's list and its close tick, sorted
// by close tick with ties in stream order, so the head is always the next
// close to become due. A late CLOSE takes cur as its tick, which puts it behind
// every close already due and ahead of every close still waiting. The head
// decides what the tick engine may do: no TICK while the head is due, no TICK
// target past its close tick, and a PUSH of its list once it is due.
module mg_close_queue (
    clk,
    rst_n,
    le_iss_valid,
    le_iss_src,
    le_iss_code,
    le_iss_list,
    le_iss_key,
    le_iss_class,
    ss_bucket_list,
    te_cur,
    te_cur_next,
    te_push_grant,
    te_close_take,
    te_close_hold,
    te_close_ready,
    te_close_list,
    te_close_clip,
    te_close_slot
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

  // A list stays here only while it is bound to a closed bucket or unbound
  // after a ROLL, and the ring always holds DATES lists, so the pool bounds
  // the number of entries.
  localparam CLOSE_MAX = POOL_SIZE - DATES;
  localparam CLOSE_T_W = WHEEL_BITS + 1;
  localparam CLOSE_E_W = CLOSE_T_W + LIST_W;
  localparam CLOSES_W = CLOSE_MAX * CLOSE_E_W;

  // Cycles after a take or a pop until the head flags are current
  localparam SETTLE_W = 2;
  localparam [SETTLE_W-1:0] HEAD_SETTLE = 2'd3;

  input clk;
  input rst_n;

  // issued operations
  /* verilator lint_off UNUSEDSIGNAL */
  input le_iss_valid;
  input [SRC_W-1:0] le_iss_src;
  input [LOP_W-1:0] le_iss_code;
  input [LIST_W-1:0] le_iss_list;
  input [KEY_W-1:0] le_iss_key;
  input [CLASS_W-1:0] le_iss_class;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SESSIONS*LIST_W-1:0] ss_bucket_list;

  // wheel position
  /* verilator lint_off UNUSEDSIGNAL */
  input [TICK_W-1:0] te_cur;
  input [TICK_W-1:0] te_cur_next;
  /* verilator lint_on UNUSEDSIGNAL */
  input te_push_grant;

  output te_close_take;
  output te_close_hold;
  output te_close_ready;
  output [LIST_W-1:0] te_close_list;
  output te_close_clip;
  output [L0_BITS-1:0] te_close_slot;

  // Issue bus, registered as it comes
  reg te_iss_valid_q;
  reg [SRC_W-1:0] te_iss_src_q;
  reg [LOP_W-1:0] te_iss_code_q;
  reg [SESS_BITS-1:0] te_iss_bucket_q;
  reg [WHEEL_BITS-1:0] te_iss_key_q;
  reg [CLASS_W-1:0] te_iss_class_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_iss_valid_q <= 1'b0;
      te_iss_src_q <= SRC_FE;
      te_iss_code_q <= LOP_NOP;
      te_iss_bucket_q <= {SESS_BITS{1'b0}};
      te_iss_key_q <= {WHEEL_BITS{1'b0}};
      te_iss_class_q <= CLASS_TIME;
    end else begin
      te_iss_valid_q <= le_iss_valid;
      te_iss_src_q <= le_iss_src;
      te_iss_code_q <= le_iss_code;
      te_iss_bucket_q <= le_iss_list[SESS_BITS-1:0];
      te_iss_key_q <= le_iss_key[WHEEL_BITS-1:0];
      te_iss_class_q <= le_iss_class;
    end
  end

  // Queue, entry 0 at the head
  reg [CLOSES_W-1:0] te_entries;
  reg [CLOSE_MAX-1:0] te_valid;

  // New entry
  // A CLOSE issues in a cycle without a TICK grant and the front end is never
  // granted right after it, so cur and the bucket binding still hold the
  // values the CLOSE was placed against, and no other take is in flight.
  wire te_take = te_iss_valid_q & (te_iss_src_q == SRC_FE) & (te_iss_code_q == LOP_CLOSE);
  wire te_take_late = (te_iss_class_q != CLASS_TIME);
  wire te_take_wrap = (te_iss_key_q <= te_cur[WHEEL_BITS-1:0]);
  wire [CLOSE_T_W-1:0] te_take_tick = {te_cur[WHEEL_BITS] ^ te_take_wrap, te_iss_key_q};
  wire [LIST_W-1:0] te_take_list = ss_bucket_list[te_iss_bucket_q*LIST_W+:LIST_W];

  // Entries that the new one goes ahead of. Every entry's tick lies in
  // [cur, cur + H), and so does the tick of a waiting CLOSE, so the sign of
  // their difference in WHEEL_BITS + 1 bits orders them and an equal tick
  // keeps stream order. A late CLOSE takes cur as its tick and goes ahead of
  // every entry that is not at cur. Both compares run side by side to keep
  // the late select off the carry chain.
  wire [CLOSE_MAX-1:0] te_ahead;

  genvar index;
  generate
    for (index = 0; index < CLOSE_MAX; index = index + 1) begin : g_ahead
      wire [CLOSE_T_W-1:0] te_tick = te_entries[index*CLOSE_E_W+LIST_W+:CLOSE_T_W];
      wire te_below = te_take_tick[WHEEL_BITS] ^ te_tick[WHEEL_BITS] ^
        (te_iss_key_q < te_tick[WHEEL_BITS-1:0]);
      wire te_after_cur = (te_tick != te_cur[CLOSE_T_W-1:0]);
      assign te_ahead[index] = ~te_valid[index] | (te_take_late ? te_after_cur : te_below);
    end
  endgenerate

  // The compare vector is registered before the shift to keep the stage
  // short. A pop in the take cycle moves it along with the entries.
  reg te_insert_q;
  reg [CLOSE_MAX-1:0] te_ahead_q;
  reg [CLOSE_E_W-1:0] te_new_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_insert_q <= 1'b0;
      te_ahead_q  <= {CLOSE_MAX{1'b0}};
    end else begin
      te_insert_q <= te_take;
      if (te_take) begin
        te_ahead_q <= te_push_grant ? {1'b1, te_ahead[CLOSE_MAX-1:1]} : te_ahead;
      end
    end
  end

  always @(posedge clk) begin
    if (te_take) begin
      te_new_q <= {te_take_late ? te_cur[CLOSE_T_W-1:0] : te_take_tick, te_take_list};
    end
  end

  // Pop of the head, then the insert into what is left. An entry that the
  // new one goes ahead of takes the entry in front of it, or the new one.
  wire [CLOSES_W-1:0] te_kept = te_push_grant ?
    {{CLOSE_E_W{1'b0}}, te_entries[CLOSES_W-1:CLOSE_E_W]} : te_entries;
  wire [CLOSE_MAX-1:0] te_kept_ahead = te_push_grant ?
    {1'b1, te_ahead_q[CLOSE_MAX-1:1]} : te_ahead_q;
  wire [CLOSES_W-1:0] te_kept_front = {te_kept[CLOSES_W-CLOSE_E_W-1:0], te_new_q};
  wire [CLOSE_MAX-1:0] te_kept_front_ahead = {te_kept_ahead[CLOSE_MAX-2:0], 1'b0};
  wire [CLOSES_W-1:0] te_entries_next;

  generate
    for (index = 0; index < CLOSE_MAX; index = index + 1) begin : g_entry
      wire te_moves = te_insert_q & te_kept_ahead[index];
      wire [CLOSE_E_W-1:0] te_shifted = te_kept_front_ahead[index] ?
        te_kept_front[index*CLOSE_E_W+:CLOSE_E_W] : te_new_q;
      assign te_entries_next[index*CLOSE_E_W+:CLOSE_E_W] = te_moves ? te_shifted :
        te_kept[index*CLOSE_E_W+:CLOSE_E_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (te_insert_q | te_push_grant) begin
      te_entries <= te_entries_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_valid <= {CLOSE_MAX{1'b0}};
    end else if (te_insert_q & ~te_push_grant) begin
      te_valid <= {te_valid[CLOSE_MAX-2:0], 1'b1};
    end else if (te_push_grant & ~te_insert_q) begin
      te_valid <= {1'b0, te_valid[CLOSE_MAX-1:1]};
    end
  end

  // Head copy and its flags
  reg te_head_valid_q;
  reg [CLOSE_T_W-1:0] te_head_tick_q;
  reg [LIST_W-1:0] te_head_list_q;
  reg te_due_q;
  reg te_clip_q;
  reg [L0_BITS-1:0] te_slot_q;
  reg [SETTLE_W-1:0] te_settle;

  wire [CLOSE_E_W-1:0] te_head_entry = te_entries[CLOSE_E_W-1:0];
  wire [CLOSE_T_W-1:0] te_head_behind = te_cur[CLOSE_T_W-1:0] - te_head_tick_q;
  wire te_head_reached = ~te_head_behind[CLOSE_T_W-1];
  wire te_head_in_page = (te_head_tick_q[CLOSE_T_W-1:PAGE_SHIFT] == te_cur_next[CLOSE_T_W-1:PAGE_SHIFT]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_head_valid_q <= 1'b0;
      te_head_tick_q <= {CLOSE_T_W{1'b0}};
      te_head_list_q <= {LIST_W{1'b0}};
      te_due_q <= 1'b0;
      te_clip_q <= 1'b0;
      te_slot_q <= {L0_BITS{1'b0}};
      te_settle <= {SETTLE_W{1'b0}};
    end else begin
      te_head_valid_q <= te_valid[0];
      te_head_tick_q <= te_head_entry[LIST_W+:CLOSE_T_W];
      te_head_list_q <= te_head_entry[LIST_W-1:0];
      te_due_q <= te_head_valid_q & te_head_reached;
      te_clip_q <= te_head_valid_q & ~te_head_reached & te_head_in_page;
      te_slot_q <= te_head_tick_q[L0_BITS-1:0];
      if (te_take | te_push_grant) begin
        te_settle <= HEAD_SETTLE;
      end else if (te_settle != {SETTLE_W{1'b0}}) begin
        te_settle <= te_settle - 1'b1;
      end
    end
  end

  // The settle count covers the insert in flight, so no TICK or PUSH sees
  // the queue half updated.
  assign te_close_take  = te_take;
  assign te_close_hold  = te_take | (te_settle != {SETTLE_W{1'b0}}) | te_due_q;
  assign te_close_ready = te_due_q & (te_settle == {SETTLE_W{1'b0}});
  assign te_close_list  = te_head_list_q;
  assign te_close_clip  = te_clip_q;
  assign te_close_slot  = te_slot_q;

endmodule
