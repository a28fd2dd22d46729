// Assertions on the front end, bound into mg_frontend
// Assertions are disabled through rst_n, which the design uses as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_frontend_checker (
    clk,
    rst_n,
    au_init_done,
    s_evt_tready,
    fe_op_valid,
    fe_op_pair,
    fe_op_amend,
    le_fe_grant,
    fe_snap_begin,
    fe_snap_end,
    fe_log_valid,
    fe_cnt_reject,
    fe_queue_level,
    fe_held,
    fe_pend_count,
    fe_log_count,
    fe_marker_count,
    fe_res_mine,
    fe_res_skip,
    fe_res_second,
    fe_skid_write,
    fe_skid_full,
    fe_skid_pop,
    fe_skid_head_valid
);
  parameter QUEUE_LIMIT = 16;
  parameter HELD_LIMIT = 25;
  parameter INFLIGHT_LIMIT = 8;
  parameter LOG_LIMIT = 8;

  input clk;
  input rst_n;
  input au_init_done;
  input s_evt_tready;
  input fe_op_valid;
  input fe_op_pair;
  input fe_op_amend;
  input le_fe_grant;
  input fe_snap_begin;
  input fe_snap_end;
  input fe_log_valid;
  input fe_cnt_reject;
  input [4:0] fe_queue_level;
  input [5:0] fe_held;
  input [3:0] fe_pend_count;
  input [3:0] fe_log_count;
  input [1:0] fe_marker_count;
  input fe_res_mine;
  input fe_res_skip;
  input fe_res_second;
  input fe_skid_write;
  input fe_skid_full;
  input fe_skid_pop;
  input fe_skid_head_valid;

  // The checks are enabled from the first cycle after reset, which also
  // keeps every $past inside a valid history.
  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // event stream
  tready_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) s_evt_tready |=> s_evt_tready);
  tready_rises :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) au_init_done |=> s_evt_tready);
  tready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) s_evt_tready && !$past(
      s_evt_tready
  ) |-> $past(
      au_init_done
  ));

  // queue occupancy
  skid_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_skid_write |-> !fe_skid_full);
  skid_pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_skid_pop |-> fe_skid_head_valid);
  queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_queue_level <= QUEUE_LIMIT);
  held_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_held <= HELD_LIMIT);
  inflight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_pend_count <= INFLIGHT_LIMIT);
  log_buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_log_count <= LOG_LIMIT);
  marker_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_marker_count != 2'd3);

  // list engine handshake
  amend_link_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    fe_op_valid && fe_op_pair && le_fe_grant |=> fe_op_valid && fe_op_amend && le_fe_grant);
  result_has_op :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_res_mine |-> fe_pend_count != 4'd0);
  skip_only_for_amend :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_res_mine && fe_res_skip |-> fe_res_second);

  // markers and log
  marker_not_with_op :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_snap_begin || fe_snap_end |-> !fe_op_valid);
  marker_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_snap_begin || fe_snap_end |=> !fe_snap_begin && !fe_snap_end);
  reject_counts_log :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_cnt_reject == fe_log_valid);

endmodule

bind mg_frontend mg_frontend_checker #(
    .QUEUE_LIMIT   (SKID_DEPTH),
    .HELD_LIMIT    (SKID_DEPTH + 9),
    .INFLIGHT_LIMIT(INFLIGHT_DEPTH),
    .LOG_LIMIT     (LOG_DEPTH)
) u_frontend_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .au_init_done      (au_init_done),
    .s_evt_tready      (s_evt_tready),
    .fe_op_valid       (fe_op_valid),
    .fe_op_pair        (fe_op_pair),
    .fe_op_amend       (fe_op_amend),
    .le_fe_grant       (le_fe_grant),
    .fe_snap_begin     (fe_snap_begin),
    .fe_snap_end       (fe_snap_end),
    .fe_log_valid      (fe_log_valid),
    .fe_cnt_reject     (fe_cnt_reject),
    .fe_queue_level    (fe_queue_level),
    .fe_held           (fe_held),
    .fe_pend_count     (fe_pend_count),
    .fe_log_count      (fe_log_count),
    .fe_marker_count   (fe_marker_count),
    .fe_res_mine       (fe_res_mine),
    .fe_res_skip       (le_res_status == RES_SKIP),
    .fe_res_second     (fe_res_kind == KIND_AMEND_SECOND),
    .fe_skid_write     (u_skid_queue.fe_mem_write),
    .fe_skid_full      (u_skid_queue.fe_mem_count == SKID_DEPTH - 2),
    .fe_skid_pop       (fe_next_take),
    .fe_skid_head_valid(fe_next_valid)
);
