// Audit unit.
// After reset we issue one CLEAR per grant under the hold until every node
// and list is written, then report INIT_DONE. A fault result holds the lists
// until software asks for a rebuild, which runs the same clear pass and waits
// for the snapshot. In between, the scrubber walks one list at a time, kept
// in place by the append, UNLINK and CHECKOUT notices from S5.
module mg_audit (
    clk,
    rst_n,
    au_op_valid,
    au_op_code,
    au_op_node,
    au_op_list,
    au_op_step,
    au_op_guard,
    le_au_grant,
    le_res_valid,
    le_res_src,
    le_res_code,
    le_res_status,
    le_res_node,
    le_res_list,
    le_res_head,
    le_res_last,
    le_res_mark,
    le_walk_append,
    le_walk_unlink,
    le_walk_checkout,
    le_walk_mark,
    le_walk_prev,
    le_walk_next,
    le_walk_head,
    le_walk_tail,
    le_idle,
    te_time_locked,
    rg_rebuild_req,
    rg_scrub_en,
    rg_scrub_interval,
    fe_snap_begin,
    fe_snap_end,
    au_init_done,
    au_hold,
    au_scrub_live,
    au_walk_prev,
    au_walk_prev_valid,
    au_walk_mark,
    au_walk_first,
    au_walk_first_valid,
    au_walk_expect,
    au_defer,
    au_fault,
    au_clearing,
    au_rebuild_ready,
    au_snapshot,
    au_recovering,
    au_pipe_wait,
    au_fault_info,
    au_cnt_scrub_list,
    au_cnt_scrub_mismatch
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

  // list engine
  output au_op_valid;
  output [LOP_W-1:0] au_op_code;
  output [NODE_AW-1:0] au_op_node;
  output [LIST_W-1:0] au_op_list;
  output [CLASS_W-1:0] au_op_step;
  output au_op_guard;
  input le_au_grant;
  input le_res_valid;
  input [SRC_W-1:0] le_res_src;
  input [LOP_W-1:0] le_res_code;
  input [RES_W-1:0] le_res_status;
  input [NODE_AW-1:0] le_res_node;
  input [LIST_W-1:0] le_res_list;
  input [NODE_AW-1:0] le_res_head;
  input le_res_last;
  input le_res_mark;
  input le_walk_append;
  input le_walk_unlink;
  input le_walk_checkout;
  input le_walk_mark;
  input [NODE_AW-1:0] le_walk_prev;
  input [NODE_AW-1:0] le_walk_next;
  input le_walk_head;
  input le_walk_tail;
  input le_idle;
  input te_time_locked;

  // control
  input rg_rebuild_req;
  input rg_scrub_en;
  input [15:0] rg_scrub_interval;
  input fe_snap_begin;
  input fe_snap_end;

  // state
  output au_init_done;
  output au_hold;
  output au_scrub_live;
  output [NODE_AW-1:0] au_walk_prev;
  output au_walk_prev_valid;
  output au_walk_mark;
  output [NODE_AW-1:0] au_walk_first;
  output au_walk_first_valid;
  output [COUNT_W-1:0] au_walk_expect;
  output au_defer;
  output au_fault;
  output au_clearing;
  output au_rebuild_ready;
  output au_snapshot;
  output au_recovering;
  output au_pipe_wait;
  output [31:0] au_fault_info;
  output au_cnt_scrub_list;
  output au_cnt_scrub_mismatch;

  // Sequencer states
  localparam AU_STATE_W = 4;
  localparam [AU_STATE_W-1:0] AU_INIT = 4'd0;
  localparam [AU_STATE_W-1:0] AU_DRAIN = 4'd1;
  localparam [AU_STATE_W-1:0] AU_RUN = 4'd2;
  localparam [AU_STATE_W-1:0] AU_FAULT = 4'd3;
  localparam [AU_STATE_W-1:0] AU_FLUSH = 4'd4;
  localparam [AU_STATE_W-1:0] AU_CLEAR = 4'd5;
  localparam [AU_STATE_W-1:0] AU_SETTLE = 4'd6;
  localparam [AU_STATE_W-1:0] AU_READY = 4'd7;
  localparam [AU_STATE_W-1:0] AU_SNAP = 4'd8;

  // FAULT_INFO fields
  // Bits 7:0 hold the cause and bits 9:8 the requestor (SRC_FE to SRC_AU) of
  // the operation that failed. Every other bit reads 0.
  localparam FAULT_CAUSE_LSB = 0;
  localparam FAULT_CAUSE_W = 8;
  localparam FAULT_SRC_LSB = 8;
  localparam [FAULT_CAUSE_W-1:0] FAULT_CAUSE_UNCORRECTABLE = 8'd1;
  localparam [FAULT_CAUSE_W-1:0] FAULT_CAUSE_MISMATCH = 8'd2;

  // Clear pass bounds
  // The pass runs for the larger of the node and list counts. The shorter
  // counter wraps and writes its words again, which is harmless.
  localparam NODES_LEAD = NODE_COUNT >= LIST_COUNT;
  localparam [NODE_AW-1:0] NODE_LAST = NODE_COUNT - 1;
  localparam [LIST_W-1:0] LIST_LAST = LIST_COUNT - 1;

  // Scrubber guard counter
  localparam GUARD_W = mg_clog2(SCRUB_GUARD + 1);
  localparam [GUARD_W-1:0] GUARD_FULL = SCRUB_GUARD;

  reg [AU_STATE_W-1:0] au_state;
  reg au_clear_valid;
  reg [NODE_AW-1:0] au_clear_node;
  reg [LIST_W-1:0] au_clear_list;
  reg au_init_done;
  reg au_hold;
  reg au_defer;
  reg au_fault;
  reg au_clear_pass;
  reg au_rebuild_ready;
  reg au_snapshot;
  reg au_recovering;
  reg au_pipe_wait;
  reg [31:0] au_fault_info;

  // Walk state
  reg [LIST_W-1:0] au_walk_list;
  reg [CLASS_W-1:0] au_walk_step;
  reg au_walk_mark_q;
  reg [NODE_AW-1:0] au_walk_next;
  reg [NODE_AW-1:0] au_walk_prev_q;
  reg au_walk_prev_valid_q;
  reg [NODE_AW-1:0] au_walk_first_q;
  reg au_walk_first_valid_q;
  reg [COUNT_W-1:0] au_walk_count;
  reg [LIST_W-1:0] au_walk_list_next;
  reg [CLASS_W-1:0] au_walk_step_next;
  reg au_walk_mark_next;
  reg [NODE_AW-1:0] au_walk_next_next;
  reg [NODE_AW-1:0] au_walk_prev_next;
  reg au_walk_prev_valid_next;
  reg [NODE_AW-1:0] au_walk_first_next;
  reg au_walk_first_valid_next;
  reg [COUNT_W-1:0] au_walk_count_next;

  // The step in flight, as it was issued
  reg au_step_busy;
  reg [LIST_W-1:0] au_step_list;
  reg [CLASS_W-1:0] au_step_kind;
  reg [NODE_AW-1:0] au_step_node;
  reg [NODE_AW-1:0] au_step_prev;
  reg au_step_prev_valid;
  reg [15:0] au_step_wait;
  reg [GUARD_W-1:0] au_guard_count;
  reg au_cnt_scrub_list;
  reg au_cnt_scrub_mismatch;

  // Results and notices from S5, taken one cycle late so that nothing of the
  // execute stage reaches the walk registers in the same cycle
  reg au_res_valid_q;
  reg [SRC_W-1:0] au_res_src_q;
  reg [LOP_W-1:0] au_res_code_q;
  reg [RES_W-1:0] au_res_status_q;
  reg [NODE_AW-1:0] au_res_node_q;
  reg [LIST_W-1:0] au_res_list_q;
  reg [NODE_AW-1:0] au_res_head_q;
  reg au_res_last_q;
  reg au_res_mark_q;
  reg au_notice_append_q;
  reg au_notice_unlink_q;
  reg au_notice_checkout_q;
  reg au_notice_mark_q;
  reg [NODE_AW-1:0] au_notice_prev_q;
  reg [NODE_AW-1:0] au_notice_next_q;
  reg au_notice_head_q;
  reg au_notice_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      au_res_valid_q <= 1'b0;
      au_res_src_q <= SRC_FE;
      au_res_code_q <= LOP_NOP;
      au_res_status_q <= RES_OK;
      au_res_node_q <= {NODE_AW{1'b0}};
      au_res_list_q <= {LIST_W{1'b0}};
      au_res_head_q <= {NODE_AW{1'b0}};
      au_res_last_q <= 1'b0;
      au_res_mark_q <= 1'b0;
      au_notice_append_q <= 1'b0;
      au_notice_unlink_q <= 1'b0;
      au_notice_checkout_q <= 1'b0;
      au_notice_mark_q <= 1'b0;
      au_notice_prev_q <= {NODE_AW{1'b0}};
      au_notice_next_q <= {NODE_AW{1'b0}};
      au_notice_head_q <= 1'b0;
      au_notice_tail_q <= 1'b0;
    end else begin
      au_res_valid_q <= le_res_valid;
      au_res_src_q <= le_res_src;
      au_res_code_q <= le_res_code;
      au_res_status_q <= le_res_status;
      au_res_node_q <= le_res_node;
      au_res_list_q <= le_res_list;
      au_res_head_q <= le_res_head;
      au_res_last_q <= le_res_last;
      au_res_mark_q <= le_res_mark;
      au_notice_append_q <= le_walk_append;
      au_notice_unlink_q <= le_walk_unlink;
      au_notice_checkout_q <= le_walk_checkout;
      au_notice_mark_q <= le_walk_mark;
      au_notice_prev_q <= le_walk_prev;
      au_notice_next_q <= le_walk_next;
      au_notice_head_q <= le_walk_head;
      au_notice_tail_q <= le_walk_tail;
    end
  end

  // Scrubber request
  // The request follows the walk with the result or notice of the last cycle
  // applied. Once it has waited SCRUB_GUARD cycles it is guarded.
  wire au_scrub_request = (au_state == AU_RUN) & rg_scrub_en & ~au_step_busy &
    (au_step_wait == 16'd0);

  assign au_op_valid = au_clear_valid | au_scrub_request;
  assign au_op_code = au_clear_valid ? LOP_CLEAR : LOP_SCRUB;
  assign au_op_node = au_clear_valid ? au_clear_node : au_walk_next_next;
  assign au_op_list = au_clear_valid ? au_clear_list : au_walk_list_next;
  assign au_op_step = au_walk_step_next;
  assign au_op_guard = au_guard_count[GUARD_W-1];

  // Walk values for the step at S5
  // The back pointer and the mark are those the step issued with, which the
  // live check keeps equal to the walk's.
  assign au_walk_prev = au_step_prev;
  assign au_walk_prev_valid = au_step_prev_valid;
  assign au_walk_mark = au_walk_mark_q;
  assign au_walk_first = au_walk_first_next;
  assign au_walk_first_valid = au_walk_first_valid_next;

  // Clear pass progress
  wire au_issue = au_clear_valid & le_au_grant;
  wire au_scrub_issue = ~au_clear_valid & au_scrub_request & le_au_grant;
  wire au_node_last = au_clear_node == NODE_LAST;
  wire au_list_last = au_clear_list == LIST_LAST;
  wire au_pass_last = NODES_LEAD ? au_node_last : au_list_last;

  // Stepped counter values
  // The kept nets stop the mapper from folding the grant into the carry
  // chain as a carry-in, so the grant only selects the next value.
  (* keep *) wire [NODE_AW-1:0] au_clear_node_plus;
  wire [LIST_W-1:0] au_clear_list_plus;

  mg_increment #(
      .WIDTH(NODE_AW)
  ) u_node_increment (
      .value(au_clear_node),
      .sum  (au_clear_node_plus)
  );

  mg_increment #(
      .WIDTH(LIST_W)
  ) u_list_increment (
      .value(au_clear_list),
      .sum  (au_clear_list_plus)
  );

  (* keep *) wire [LIST_W-1:0] au_clear_list_after = au_list_last ? {LIST_W{1'b0}} :
    au_clear_list_plus;

  // Scrubber results
  // A step that fails a check is a fault result at S5. Only passing, STALE
  // and SKIP steps reach the walk.
  wire au_scrub_returned = au_res_valid_q & (au_res_src_q == SRC_AU) & (au_res_code_q == LOP_SCRUB);
  wire au_scrub_result = au_scrub_returned & (au_state == AU_RUN);
  wire au_scrub_ok = au_scrub_result & (au_res_status_q == RES_OK);
  wire au_walk_end = au_scrub_ok & au_res_last_q;
  wire au_walk_skip = au_scrub_result & (au_res_status_q == RES_SKIP);
  wire au_scrub_mismatch = le_res_valid & (le_res_src == SRC_AU) & (le_res_code == LOP_SCRUB) &
    (le_res_status == RES_MISMATCH);

  // Notices
  // Until its start step is back the walk of a list takes only a CHECKOUT.
  wire au_notice_on = (au_state == AU_RUN) & au_res_valid_q & (au_res_list_q == au_walk_list);
  wire au_walk_started = au_walk_step != SCRUB_START;
  wire au_notice_checkout = au_notice_on & au_notice_checkout_q;
  wire au_notice_append = au_notice_on & au_walk_started & au_notice_append_q;
  wire au_notice_unlink = au_notice_on & au_walk_started & au_notice_unlink_q;
  wire au_notice_marked = au_notice_mark_q == au_walk_mark_q;
  wire au_notice_prev = au_notice_unlink & au_notice_marked & au_walk_prev_valid_q &
    (au_res_node_q == au_walk_prev_q);
  wire au_notice_first = au_notice_unlink & au_notice_marked & au_walk_first_valid_q &
    (au_res_node_q == au_walk_first_q);
  wire au_notice_next = au_notice_unlink & ~au_notice_marked & (au_walk_step == SCRUB_NODE) &
    (au_res_node_q == au_walk_next);
  wire au_notice_last_old = au_notice_tail_q |
    (au_walk_first_valid_q & (au_notice_next_q == au_walk_first_q));
  wire au_walk_done = au_walk_end | au_walk_skip | au_notice_checkout;
  wire [LIST_W-1:0] au_list_after = (au_walk_list == LIST_LAST) ? {LIST_W{1'b0}} :
    au_walk_list + 1'b1;

  // Walk counts
  // The count that the list must hold when a step at S5 ends the walk is
  // chosen from counts taken off the walk register, so only the notice of
  // the last cycle selects it.
  wire [COUNT_W-1:0] au_count_one = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] au_walk_count_up = au_walk_count + au_count_one;
  wire [COUNT_W-1:0] au_walk_count_down = au_walk_count - au_count_one;
  wire [COUNT_W-1:0] au_walk_count_up2 = au_walk_count + {{(COUNT_W - 2) {1'b0}}, 2'd2};
  wire au_count_rise = au_notice_append;
  wire au_count_fall = au_notice_unlink & au_notice_marked;
  wire [COUNT_W-1:0] au_expect_node = au_count_rise ? au_walk_count_up2 :
    au_count_fall ? au_walk_count : au_walk_count_up;
  wire [COUNT_W-1:0] au_expect_end = au_count_rise ? au_walk_count_up :
    au_count_fall ? au_walk_count_down : au_walk_count;
  assign au_walk_expect = (au_step_kind == SCRUB_NODE) ? au_expect_node : au_expect_end;

  // Fault detection
  // Operations issued before a rebuild have left the pipeline by the time the
  // clear pass starts, so a fault result in CLEAR, READY or SNAP is a new one.
  wire au_fault_hit = le_res_valid & ((le_res_status == RES_FAULT) | au_scrub_mismatch);
  wire au_watching = au_state == AU_RUN || au_state == AU_CLEAR || au_state == AU_SETTLE ||
    au_state == AU_READY || au_state == AU_SNAP;

  // CLEARING shows in the cycle of the request, so a STATUS read right
  // behind the CTRL write, whose data is taken in its setup phase, sees it.
  wire au_rebuild_start = (au_state == AU_FAULT) & rg_rebuild_req;

  assign au_clearing = au_clear_pass | au_rebuild_start;

  // Sequencer
  // au_pipe_wait is high in FLUSH and SETTLE, where we wait for an empty list
  // pipeline. The front end holds CLOSE and ROLL back then, because a book
  // that sends them without pause would otherwise keep the pipeline busy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      au_state <= AU_INIT;
      au_pipe_wait <= 1'b0;
      au_clear_valid <= 1'b1;
      au_init_done <= 1'b0;
      au_hold <= 1'b1;
      au_defer <= 1'b0;
      au_fault <= 1'b0;
      au_clear_pass <= 1'b0;
      au_rebuild_ready <= 1'b0;
      au_snapshot <= 1'b0;
      au_recovering <= 1'b0;
      au_fault_info <= 32'd0;
    end else if (au_watching && au_fault_hit) begin
      au_clear_valid <= 1'b0;
      au_fault <= 1'b1;
      au_hold <= 1'b1;
      au_defer <= 1'b1;
      au_recovering <= 1'b1;
      au_clear_pass <= 1'b0;
      au_rebuild_ready <= 1'b0;
      au_snapshot <= 1'b0;
      au_pipe_wait <= 1'b0;
      au_fault_info[FAULT_CAUSE_LSB+:FAULT_CAUSE_W] <= au_scrub_mismatch ? FAULT_CAUSE_MISMATCH :
        FAULT_CAUSE_UNCORRECTABLE;
      au_fault_info[FAULT_SRC_LSB+:SRC_W] <= le_res_src;
      au_state <= AU_FAULT;
    end else begin
      case (au_state)
        AU_INIT, AU_CLEAR: begin
          if (au_issue) begin
            if (au_pass_last) begin
              au_clear_valid <= 1'b0;
              au_pipe_wait <= au_state == AU_CLEAR;
              au_state <= (au_state == AU_INIT) ? AU_DRAIN : AU_SETTLE;
            end
          end
        end

        AU_DRAIN: begin
          if (le_idle && te_time_locked) begin
            au_init_done <= 1'b1;
            au_hold <= 1'b0;
            au_state <= AU_RUN;
          end
        end

        AU_FAULT: begin
          if (au_rebuild_start) begin
            au_clear_pass <= 1'b1;
            au_pipe_wait <= 1'b1;
            au_state <= AU_FLUSH;
          end
        end

        AU_FLUSH: begin
          if (le_idle) begin
            au_clear_valid <= 1'b1;
            au_pipe_wait <= 1'b0;
            au_state <= AU_CLEAR;
          end
        end

        AU_SETTLE: begin
          if (le_idle) begin
            au_clear_pass <= 1'b0;
            au_pipe_wait <= 1'b0;
            au_rebuild_ready <= 1'b1;
            au_state <= AU_READY;
          end
        end

        AU_READY: begin
          if (fe_snap_begin) begin
            au_rebuild_ready <= 1'b0;
            au_snapshot <= 1'b1;
            au_hold <= 1'b0;
            au_state <= AU_SNAP;
          end
        end

        AU_SNAP: begin
          if (fe_snap_end) begin
            au_snapshot <= 1'b0;
            au_fault <= 1'b0;
            au_recovering <= 1'b0;
            au_defer <= 1'b0;
            au_state <= AU_RUN;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Walk after the result or notice of the last cycle
  always @(*) begin
    au_walk_list_next = au_walk_list;
    au_walk_step_next = au_walk_step;
    au_walk_mark_next = au_walk_mark_q;
    au_walk_next_next = au_walk_next;
    au_walk_prev_next = au_walk_prev_q;
    au_walk_prev_valid_next = au_walk_prev_valid_q;
    au_walk_first_next = au_walk_first_q;
    au_walk_first_valid_next = au_walk_first_valid_q;
    au_walk_count_next = au_walk_count;
    if (au_walk_done) begin
      au_walk_list_next = au_list_after;
      au_walk_step_next = SCRUB_START;
      au_walk_prev_valid_next = 1'b0;
      au_walk_first_valid_next = 1'b0;
      au_walk_count_next = {COUNT_W{1'b0}};
    end else if (au_scrub_ok) begin
      if (au_walk_step == SCRUB_START) begin
        au_walk_step_next = SCRUB_NODE;
        au_walk_mark_next = au_res_mark_q;
        au_walk_next_next = au_res_head_q;
        au_walk_prev_valid_next = 1'b0;
        au_walk_first_valid_next = 1'b0;
        au_walk_count_next = {COUNT_W{1'b0}};
      end else begin
        au_walk_prev_next = au_walk_next;
        au_walk_prev_valid_next = 1'b1;
        au_walk_next_next = au_res_head_q;
        au_walk_count_next = au_walk_count_up;
      end
    end else if (au_notice_append) begin
      au_walk_count_next = au_walk_count_up;
      if (!au_walk_first_valid_q) begin
        au_walk_first_next = au_res_node_q;
        au_walk_first_valid_next = 1'b1;
      end
    end else if (au_notice_unlink) begin
      if (au_notice_marked) begin
        au_walk_count_next = au_walk_count_down;
      end
      if (au_notice_prev) begin
        au_walk_prev_next = au_notice_prev_q;
        au_walk_prev_valid_next = ~au_notice_head_q;
      end
      if (au_notice_first) begin
        au_walk_first_next = au_notice_next_q;
        au_walk_first_valid_next = ~au_notice_tail_q;
      end
      if (au_notice_next) begin
        au_walk_next_next = au_notice_next_q;
        if (au_notice_last_old) begin
          au_walk_step_next = SCRUB_END;
        end
      end
    end
  end

  // A step is live while the walk would still issue it, the result or
  // notice of the last cycle included. Appends change none of the fields.
  wire au_step_same_node = (au_walk_step_next != SCRUB_NODE) | (au_step_node == au_walk_next_next);
  wire au_step_same_prev = (au_walk_step_next != SCRUB_NODE) |
    ((au_step_prev_valid == au_walk_prev_valid_next) &
    (~au_walk_prev_valid_next | (au_step_prev == au_walk_prev_next)));
  assign au_scrub_live = au_step_busy & ~au_scrub_returned &
    (au_step_list == au_walk_list_next) & (au_step_kind == au_walk_step_next) &
    au_step_same_node & au_step_same_prev;

  // Clear pass counters
  // They step on every CLEAR grant, also in the cycle of a fault, which a
  // rebuild undoes when it starts the pass again. Keeping them out of the
  // fault branch keeps the execute result off their enables.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      au_clear_node <= {NODE_AW{1'b0}};
      au_clear_list <= {LIST_W{1'b0}};
    end else if ((au_state == AU_FLUSH) && le_idle) begin
      au_clear_node <= {NODE_AW{1'b0}};
      au_clear_list <= {LIST_W{1'b0}};
    end else if (au_issue) begin
      au_clear_node <= au_clear_node_plus;
      au_clear_list <= au_clear_list_after;
    end
  end

  // Walk sequencer
  // A round starts at list 0 after reset and after SNAP_END, and the walk
  // stops in FAULT. With SCRUB_EN clear the walk issues nothing but keeps
  // taking results and notices.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      au_walk_list <= {LIST_W{1'b0}};
      au_walk_step <= SCRUB_START;
      au_walk_mark_q <= 1'b0;
      au_walk_next <= {NODE_AW{1'b0}};
      au_walk_prev_q <= {NODE_AW{1'b0}};
      au_walk_prev_valid_q <= 1'b0;
      au_walk_first_q <= {NODE_AW{1'b0}};
      au_walk_first_valid_q <= 1'b0;
      au_walk_count <= {COUNT_W{1'b0}};
      au_step_busy <= 1'b0;
      au_step_list <= {LIST_W{1'b0}};
      au_step_kind <= SCRUB_START;
      au_step_node <= {NODE_AW{1'b0}};
      au_step_prev <= {NODE_AW{1'b0}};
      au_step_prev_valid <= 1'b0;
      au_step_wait <= 16'd0;
      au_guard_count <= {GUARD_W{1'b0}};
      au_cnt_scrub_list <= 1'b0;
      au_cnt_scrub_mismatch <= 1'b0;
    end else begin
      au_cnt_scrub_list <= au_walk_done;
      au_cnt_scrub_mismatch <= au_watching & au_scrub_mismatch;

      if (au_step_wait != 16'd0) begin
        au_step_wait <= au_step_wait - 1'b1;
      end

      if (!au_scrub_request || au_scrub_issue) begin
        au_guard_count <= {GUARD_W{1'b0}};
      end else if (au_guard_count != GUARD_FULL) begin
        au_guard_count <= au_guard_count + 1'b1;
      end

      if (au_state != AU_RUN) begin
        au_walk_list <= {LIST_W{1'b0}};
        au_walk_step <= SCRUB_START;
        au_walk_prev_valid_q <= 1'b0;
        au_walk_first_valid_q <= 1'b0;
        au_walk_count <= {COUNT_W{1'b0}};
        au_step_busy <= 1'b0;
      end else begin
        if (au_scrub_issue) begin
          au_step_busy <= 1'b1;
          au_step_list <= au_walk_list_next;
          au_step_kind <= au_walk_step_next;
          au_step_node <= au_walk_next_next;
          au_step_prev <= au_walk_prev_next;
          au_step_prev_valid <= au_walk_prev_valid_next;
          au_step_wait <= rg_scrub_interval;
        end
        if (au_scrub_result) begin
          au_step_busy <= 1'b0;
        end

        au_walk_list <= au_walk_list_next;
        au_walk_step <= au_walk_step_next;
        au_walk_mark_q <= au_walk_mark_next;
        au_walk_next <= au_walk_next_next;
        au_walk_prev_q <= au_walk_prev_next;
        au_walk_prev_valid_q <= au_walk_prev_valid_next;
        au_walk_first_q <= au_walk_first_next;
        au_walk_first_valid_q <= au_walk_first_valid_next;
        au_walk_count <= au_walk_count_next;
      end
    end
  end

endmodule
