// Bound checker for the audit unit
// Assertions are gated by rst_n, which the design uses as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_audit_checker (
    clk,
    rst_n,
    au_op_valid,
    au_op_code,
    au_op_node,
    au_op_list,
    le_au_grant,
    le_res_valid,
    le_res_src,
    le_res_code,
    le_res_status,
    le_idle,
    te_time_locked,
    rg_rebuild_req,
    rg_scrub_en,
    rg_scrub_interval,
    fe_snap_begin,
    fe_snap_end,
    au_init_done,
    au_hold,
    au_defer,
    au_fault,
    au_clearing,
    au_rebuild_ready,
    au_snapshot,
    au_recovering,
    au_pipe_wait,
    au_fault_info,
    au_cnt_scrub_list,
    au_cnt_scrub_mismatch,
    au_scrub_live,
    au_op_guard,
    le_walk_checkout,
    scrub_mismatch,
    walk_count,
    walk_list,
    walk_step,
    walk_prev_valid,
    walk_first_valid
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

  // The checker reads only a part of the shared set.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic au_op_valid;
  input logic [LOP_W-1:0] au_op_code;
  input logic [NODE_AW-1:0] au_op_node;
  input logic [LIST_W-1:0] au_op_list;
  input logic le_au_grant;
  input logic le_res_valid;
  input logic [SRC_W-1:0] le_res_src;
  input logic [LOP_W-1:0] le_res_code;
  input logic [RES_W-1:0] le_res_status;
  input logic le_idle;
  input logic te_time_locked;
  input logic rg_rebuild_req;
  input logic rg_scrub_en;
  input logic [15:0] rg_scrub_interval;
  input logic fe_snap_begin;
  input logic fe_snap_end;
  input logic au_init_done;
  input logic au_hold;
  input logic au_defer;
  input logic au_fault;
  input logic au_clearing;
  input logic au_rebuild_ready;
  input logic au_snapshot;
  input logic au_recovering;
  input logic au_pipe_wait;
  input logic [31:0] au_fault_info;
  input logic au_cnt_scrub_list;
  input logic au_cnt_scrub_mismatch;
  input logic au_scrub_live;
  input logic au_op_guard;
  input logic le_walk_checkout;
  input logic scrub_mismatch;
  input logic [COUNT_W-1:0] walk_count;
  input logic [LIST_W-1:0] walk_list;
  input logic [CLASS_W-1:0] walk_step;
  input logic walk_prev_valid;
  input logic walk_first_valid;

  localparam CLEAR_COUNT = (NODE_COUNT > LIST_COUNT) ? NODE_COUNT : LIST_COUNT;
  localparam CLEAR_W = mg_clog2(CLEAR_COUNT + 1);
  localparam NODES_LEAD = NODE_COUNT >= LIST_COUNT;
  localparam FAULT_SRC_LSB = 8;

  // The list pipeline empties within its seven stages once CLOSE and ROLL
  // wait, so the clear pass waits for it no longer than this, before its
  // first CLEAR and after its last one.
  localparam PIPE_WAIT_MAX = 8;

  logic past_valid;
  logic past2_valid;
  logic [3:0] pipe_wait_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_wait_cycles <= '0;
    end else if (!au_pipe_wait) begin
      pipe_wait_cycles <= '0;
    end else if (pipe_wait_cycles != 4'hF) begin
      pipe_wait_cycles <= pipe_wait_cycles + 4'd1;
    end
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid  <= 1'b0;
      past2_valid <= 1'b0;
    end else begin
      past_valid  <= 1'b1;
      past2_valid <= past_valid;
    end
  end

  // Clear pass tracking
  // Our own counters give the node and list that every CLEAR must carry. The
  // seen flags count how many distinct words the pass has written.
  wire clear_issue = au_op_valid && le_au_grant && (au_op_code == LOP_CLEAR);
  logic [CLEAR_W-1:0] clear_count;
  logic [NODE_AW-1:0] expect_node;
  logic [LIST_W-1:0] expect_list;
  logic node_seen[NODE_COUNT];
  logic list_seen[LIST_COUNT];
  logic [CLEAR_W-1:0] nodes_covered;
  logic [CLEAR_W-1:0] lists_covered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_count   <= '0;
      expect_node   <= '0;
      expect_list   <= '0;
      nodes_covered <= '0;
      lists_covered <= '0;
      for (int node = 0; node < NODE_COUNT; node++) node_seen[node] <= 1'b0;
      for (int list = 0; list < LIST_COUNT; list++) list_seen[list] <= 1'b0;
    end else if (clear_issue && !au_init_done) begin
      clear_count <= clear_count + 1'b1;
      expect_node <= expect_node + 1'b1;
      expect_list <= (int'(expect_list) == LIST_COUNT - 1) ? '0 : expect_list + 1'b1;
      node_seen[au_op_node] <= 1'b1;
      list_seen[au_op_list] <= 1'b1;
      if (!node_seen[au_op_node]) nodes_covered <= nodes_covered + 1'b1;
      if (!list_seen[au_op_list]) lists_covered <= lists_covered + 1'b1;
    end
  end

  // Init done edge
  logic init_done_last;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_last <= 1'b0;
    else init_done_last <= au_init_done;
  end

  wire init_rise = au_init_done && !init_done_last;
  // The seen flags are read into public variables. Verilator would otherwise
  // fold the read into the property and keep a sampled copy of the whole
  // array, which it refreshes every cycle.
  wire node_seen_op /* verilator public_flat_rd */ = node_seen[au_op_node];
  wire list_seen_op /* verilator public_flat_rd */ = list_seen[au_op_list];
  wire repeat_clear = NODES_LEAD ? node_seen_op : list_seen_op;
  wire pass_complete = (int'(clear_count) == CLEAR_COUNT) && (int'(nodes_covered) == NODE_COUNT) &&
    (int'(lists_covered) == LIST_COUNT);
  wire fault_result = le_res_valid && ((le_res_status == RES_FAULT) || scrub_mismatch);

  // Scrubber tracking
  // We count SCRUB steps in flight and the cycles since the last one, and
  // keep the interval that was in force when it issued.
  wire scrub_issue = au_op_valid && le_au_grant && (au_op_code == LOP_SCRUB);
  wire scrub_result = le_res_valid && (le_res_src == SRC_AU) && (le_res_code == LOP_SCRUB);
  logic [1:0] scrub_outstanding;
  logic [16:0] scrub_gap;
  logic [15:0] scrub_interval_issued;
  logic scrub_seen;
  logic [7:0] scrub_waited;

  // A waiting SCRUB request counts its ungranted cycles for the guard.
  wire scrub_waiting = au_op_valid && (au_op_code == LOP_SCRUB) && !le_au_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_outstanding <= '0;
      scrub_gap <= '0;
      scrub_interval_issued <= '0;
      scrub_seen <= 1'b0;
      scrub_waited <= '0;
    end else begin
      if (!scrub_waiting) begin
        scrub_waited <= '0;
      end else if (scrub_waited != 8'hFF) begin
        scrub_waited <= scrub_waited + 8'd1;
      end
      scrub_outstanding <= scrub_outstanding + 2'(scrub_issue) - 2'(scrub_result);
      if (scrub_issue) begin
        scrub_gap <= 17'd1;
        scrub_interval_issued <= rg_scrub_interval;
        scrub_seen <= 1'b1;
      end else if (scrub_gap != '1) begin
        scrub_gap <= scrub_gap + 1'b1;
      end
    end
  end

  // Rebuild pass tracking
  // The rebuild clears the same words in the same order as the init pass,
  // counted from the rise of CLEARING.
  logic clearing_last;
  logic ready_last;
  logic snapshot_last;
  logic [CLEAR_W-1:0] rebuild_count;
  logic [NODE_AW-1:0] rebuild_node;
  logic [LIST_W-1:0] rebuild_list;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_last <= 1'b0;
      ready_last    <= 1'b0;
      snapshot_last <= 1'b0;
      rebuild_count <= '0;
      rebuild_node  <= '0;
      rebuild_list  <= '0;
    end else begin
      clearing_last <= au_clearing;
      ready_last    <= au_rebuild_ready;
      snapshot_last <= au_snapshot;
      if (au_clearing && !clearing_last) begin
        rebuild_count <= '0;
        rebuild_node  <= '0;
        rebuild_list  <= '0;
      end else if (clear_issue && au_init_done) begin
        rebuild_count <= rebuild_count + 1'b1;
        rebuild_node  <= rebuild_node + 1'b1;
        rebuild_list  <= (int'(rebuild_list) == LIST_COUNT - 1) ? '0 : rebuild_list + 1'b1;
      end
    end
  end

  wire ready_rise = au_rebuild_ready && !ready_last;
  wire snapshot_rise = au_snapshot && !snapshot_last;
  wire clearing_rise = au_clearing && !clearing_last;
  wire rebuild_phase = au_clearing || au_rebuild_ready || au_snapshot;
  wire one_phase = ($countones({au_clearing, au_rebuild_ready, au_snapshot}) <= 1);

  // Verible breaks every $past call across several lines, so the properties
  // below are laid out by hand.
  // verilog_format: off

  // Request interface
  // A waiting SCRUB follows the walk, so only a CLEAR is held steady.
  assert_op_stable : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(au_op_valid && !le_au_grant && (au_op_code == LOP_CLEAR)) ||
      (au_op_valid && (au_op_code == $past(au_op_code)) && (au_op_node == $past(au_op_node)) &&
        (au_op_list == $past(au_op_list))));
  assert_op_codes : assert property (@(posedge clk)
    !rst_n || !past_valid || !au_op_valid || (au_op_code == LOP_CLEAR) ||
      (au_op_code == LOP_SCRUB));
  assert_op_in_clear_pass : assert property (@(posedge clk)
    !rst_n || !past_valid || !au_op_valid || (au_op_code != LOP_CLEAR) || !au_init_done ||
      au_clearing);

  // Clear pass coverage
  assert_clear_sequence : assert property (@(posedge clk)
    !rst_n || !past_valid || !clear_issue || au_init_done ||
      ((au_op_node == expect_node) && (au_op_list == expect_list)));
  assert_clear_once : assert property (@(posedge clk)
    !rst_n || !past_valid || !clear_issue || au_init_done || !repeat_clear);
  assert_pipe_wait_bounded : assert property (@(posedge clk)
    !rst_n || !past_valid || (int'(pipe_wait_cycles) <= PIPE_WAIT_MAX));
  assert_clear_bounded : assert property (@(posedge clk)
    !rst_n || !past_valid || (int'(clear_count) <= CLEAR_COUNT));
  assert_init_complete : assert property (@(posedge clk)
    !rst_n || !past_valid || !init_rise || (pass_complete && $past(le_idle && te_time_locked)));

  // Hold and init done
  assert_hold_before_init : assert property (@(posedge clk)
    !rst_n || !past_valid || au_init_done || au_hold);
  assert_init_sticky : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(au_init_done) || au_init_done);
  assert_hold_released : assert property (@(posedge clk)
    !rst_n || !past_valid || !init_rise || !au_hold);
  assert_hold_cause : assert property (@(posedge clk)
    !rst_n || !past_valid || !au_hold || !au_init_done || au_fault);

  // Fault entry
  assert_fault_entry : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(au_init_done && fault_result) || (au_fault && au_hold && au_recovering));
  assert_fault_cause : assert property (@(posedge clk)
    !rst_n || !past_valid || $past(au_fault) || !au_fault || $past(au_init_done && fault_result));
  assert_fault_source : assert property (@(posedge clk)
    !rst_n || !past_valid || $past(au_fault) || !au_fault ||
      (au_fault_info[FAULT_SRC_LSB+:SRC_W] == $past(le_res_src)));
  assert_fault_mismatch_cause : assert property (@(posedge clk)
    !rst_n || !past_valid || $past(au_fault) || !au_fault ||
      ((au_fault_info[7:0] == 8'd2) == $past(scrub_mismatch)));

  assert_fault_sticky : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(au_fault) || au_fault || $past(au_snapshot && fe_snap_end));
  assert_fault_recovering : assert property (@(posedge clk)
    !rst_n || !past_valid || (au_fault == au_recovering));
  assert_fault_info_kept : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(au_fault) || (au_fault_info == $past(au_fault_info)) ||
      $past(fault_result && rebuild_phase));
  assert_no_fault_before_init : assert property (@(posedge clk)
    !rst_n || !past_valid || au_init_done || (!au_fault && !au_recovering));

  // Rebuild sequence
  assert_rebuild_in_fault : assert property (@(posedge clk)
    !rst_n || !past_valid || !rebuild_phase || (au_fault && au_init_done));
  assert_rebuild_one_phase : assert property (@(posedge clk)
    !rst_n || !past_valid || one_phase);
  assert_defer_span : assert property (@(posedge clk)
    !rst_n || !past_valid || (au_defer == au_fault));
  assert_hold_span : assert property (@(posedge clk)
    !rst_n || !past_valid || !au_init_done || (au_hold == (au_fault && !au_snapshot)));
  assert_clearing_cause : assert property (@(posedge clk)
    !rst_n || !past_valid || !clearing_rise ||
      (rg_rebuild_req && au_fault && !au_rebuild_ready && !au_snapshot));
  assert_rebuild_sequence : assert property (@(posedge clk)
    !rst_n || !past_valid || !clear_issue || !au_init_done ||
      ((au_op_node == rebuild_node) && (au_op_list == rebuild_list)));
  assert_rebuild_complete : assert property (@(posedge clk)
    !rst_n || !past_valid || !ready_rise ||
      ((int'(rebuild_count) == CLEAR_COUNT) && $past(au_clearing && le_idle)));
  assert_snapshot_cause : assert property (@(posedge clk)
    !rst_n || !past_valid || !snapshot_rise || $past(au_rebuild_ready && fe_snap_begin));

  // Scrubber
  assert_scrub_when : assert property (@(posedge clk)
    !rst_n || !past_valid || !au_op_valid || (au_op_code != LOP_SCRUB) ||
      (au_init_done && !au_fault && !au_hold && rg_scrub_en));
  assert_scrub_one_step : assert property (@(posedge clk)
    !rst_n || !past_valid || (scrub_outstanding <= 2'd1));
  assert_scrub_result_issued : assert property (@(posedge clk)
    !rst_n || !past_valid || !scrub_result || (scrub_outstanding == 2'd1));
  assert_scrub_interval : assert property (@(posedge clk)
    !rst_n || !past_valid || !scrub_issue || !scrub_seen ||
      (scrub_gap >= {1'b0, scrub_interval_issued}));
  assert_scrub_live_in_flight : assert property (@(posedge clk)
    !rst_n || !past_valid || !au_scrub_live || (scrub_outstanding == 2'd1));
  assert_scrub_result_stale : assert property (@(posedge clk)
    !rst_n || !past_valid || !scrub_result || au_scrub_live || (le_res_status == RES_STALE) ||
      au_fault);
  assert_scrub_counts_apart : assert property (@(posedge clk)
    !rst_n || !past_valid || !(au_cnt_scrub_list && au_cnt_scrub_mismatch));
  assert_scrub_list_pass : assert property (@(posedge clk)
    !rst_n || !past2_valid || !au_cnt_scrub_list ||
      $past((scrub_result && ((le_res_status == RES_OK) || (le_res_status == RES_SKIP))) ||
        le_walk_checkout, 2));
  assert_scrub_mismatch_fault : assert property (@(posedge clk)
    !rst_n || !past_valid || !au_cnt_scrub_mismatch ||
      (au_fault && ($past(au_fault) || (au_fault_info[7:0] == 8'd2 &&
        au_fault_info[FAULT_SRC_LSB+:SRC_W] == SRC_AU))));
  assert_scrub_mismatch_cause : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(scrub_result && (le_res_status == RES_MISMATCH)) ||
      au_cnt_scrub_mismatch);
  assert_scrub_count_bound : assert property (@(posedge clk)
    !rst_n || !past_valid || (int'(walk_count) <= NODE_COUNT));
  assert_scrub_list_range : assert property (@(posedge clk)
    !rst_n || !past_valid || (int'(walk_list) < LIST_COUNT));
  assert_scrub_restart : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(au_fault) || au_fault || (walk_list == '0));

  // Walk state
  // Before its start step is back a walk has counted nothing. The guard
  // rises exactly when a request has waited SCRUB_GUARD cycles.
  assert_walk_step_kind : assert property (@(posedge clk)
    !rst_n || !past_valid || (walk_step == SCRUB_START) || (walk_step == SCRUB_NODE) ||
      (walk_step == SCRUB_END));
  assert_walk_start_clean : assert property (@(posedge clk)
    !rst_n || !past_valid || (walk_step != SCRUB_START) ||
      ((walk_count == '0) && !walk_prev_valid && !walk_first_valid));
  assert_scrub_guard_late : assert property (@(posedge clk)
    !rst_n || !past_valid || !au_op_guard || !au_op_valid || (au_op_code != LOP_SCRUB) ||
      (int'(scrub_waited) >= SCRUB_GUARD));
  assert_scrub_guard_rises : assert property (@(posedge clk)
    !rst_n || !past_valid || !au_op_valid || (au_op_code != LOP_SCRUB) ||
      (int'(scrub_waited) < SCRUB_GUARD) || au_op_guard);

  // verilog_format: on

endmodule

bind mg_audit mg_audit_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_audit_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .au_op_valid          (au_op_valid),
    .au_op_code           (au_op_code),
    .au_op_node           (au_op_node),
    .au_op_list           (au_op_list),
    .le_au_grant          (le_au_grant),
    .le_res_valid         (le_res_valid),
    .le_res_src           (le_res_src),
    .le_res_code          (le_res_code),
    .le_res_status        (le_res_status),
    .le_idle              (le_idle),
    .te_time_locked       (te_time_locked),
    .rg_rebuild_req       (rg_rebuild_req),
    .rg_scrub_en          (rg_scrub_en),
    .rg_scrub_interval    (rg_scrub_interval),
    .fe_snap_begin        (fe_snap_begin),
    .fe_snap_end          (fe_snap_end),
    .au_init_done         (au_init_done),
    .au_hold              (au_hold),
    .au_defer             (au_defer),
    .au_fault             (au_fault),
    .au_clearing          (au_clearing),
    .au_rebuild_ready     (au_rebuild_ready),
    .au_snapshot          (au_snapshot),
    .au_recovering        (au_recovering),
    .au_pipe_wait         (au_pipe_wait),
    .au_fault_info        (au_fault_info),
    .au_cnt_scrub_list    (au_cnt_scrub_list),
    .au_cnt_scrub_mismatch(au_cnt_scrub_mismatch),
    .au_scrub_live        (au_scrub_live),
    .au_op_guard          (au_op_guard),
    .le_walk_checkout     (le_walk_checkout),
    .scrub_mismatch       (au_scrub_mismatch),
    .walk_count           (au_walk_count),
    .walk_list            (au_walk_list),
    .walk_step            (au_walk_step),
    .walk_prev_valid      (au_walk_prev_valid_q),
    .walk_first_valid     (au_walk_first_valid_q)
);
