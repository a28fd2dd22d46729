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
    fe_op_reuse,
    fe_op_unlink,
    le_fe_grant,
    fe_snap_begin,
    fe_snap_end,
    fe_log_valid,
    fe_cnt_reject,
    fe_queue_level,
    fe_held,
    fe_pend_count,
    fe_log_count,
    fe_log_booked,
    fe_log_staged,
    fe_marker_count,
    fe_res_mine,
    fe_res_skip,
    fe_res_second,
    fe_skid_write,
    fe_skid_full,
    fe_skid_pop,
    fe_skid_head_valid,
    s_evt_tvalid,
    s_evt_tlast,
    fe_evt_settled,
    fe_left_index,
    fe_left_done,
    fe_final_index,
    fe_final_done
);
  parameter QUEUE_LIMIT = 16;
  parameter HELD_LIMIT = 25;
  parameter INFLIGHT_LIMIT = 8;
  parameter LOG_LIMIT = 8;
  parameter SETTLE_LAG = 24;

  input clk;
  input rst_n;
  input au_init_done;
  input s_evt_tready;
  input fe_op_valid;
  input fe_op_pair;
  input fe_op_amend;
  input fe_op_reuse;
  input fe_op_unlink;
  input le_fe_grant;
  input fe_snap_begin;
  input fe_snap_end;
  input fe_log_valid;
  input fe_cnt_reject;
  input [4:0] fe_queue_level;
  input [5:0] fe_held;
  input [3:0] fe_pend_count;
  input [3:0] fe_log_count;
  input [3:0] fe_log_booked;
  input [1:0] fe_log_staged;
  input [1:0] fe_marker_count;
  input fe_res_mine;
  input fe_res_skip;
  input fe_res_second;
  input fe_skid_write;
  input fe_skid_full;
  input fe_skid_pop;
  input fe_skid_head_valid;
  input s_evt_tvalid;
  input s_evt_tlast;
  input fe_evt_settled;
  input [31:0] fe_left_index;
  input fe_left_done;
  input [31:0] fe_final_index;
  input fe_final_done;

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
  log_booked_counts_staged :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    fe_log_booked == fe_log_count + {2'b00, fe_log_staged});
  marker_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_marker_count != 2'd3);

  // list engine handshake
  amend_link_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    fe_op_valid && fe_op_pair && le_fe_grant |=> fe_op_valid && le_fe_grant && !fe_op_pair &&
      fe_op_amend == !$past(fe_op_reuse));
  reuse_is_unlink_half :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    fe_op_valid && fe_op_reuse |-> fe_op_pair && fe_op_unlink);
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

  // Settle pulses against our own framing and finish records
  // An event is finished when it leaves the op register without a list
  // operation, or when its last result returns. Every TLAST beat records how
  // many events had been framed by then, and its settle is due once all of
  // them have finished in order.
  localparam RING = 64;
  localparam BEATS = 256;

  int unsigned framed;
  int unsigned frontier;
  int unsigned arrivals;
  int unsigned settles;
  int unsigned framed_at[BEATS];
  logic [RING-1:0] finished;
  logic [1:0] frame;
  int unsigned overdue_cycles;

  wire beat = s_evt_tvalid && s_evt_tready;
  wire frames = beat && (frame == 2'd0 && s_evt_tlast || frame == 2'd1);
  wire [31:0] framed_now = framed + (frames ? 32'd1 : 32'd0);

  int unsigned frontier_next;
  always_comb begin
    logic [RING-1:0] done;
    done = finished;
    if (fe_left_done) done[fe_left_index%RING] = 1'b1;
    if (fe_final_done) done[fe_final_index%RING] = 1'b1;
    frontier_next = frontier;
    for (int step = 0; step < RING; step++) begin
      if (frontier_next < framed && done[frontier_next%RING]) frontier_next++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framed <= 0;
      frontier <= 0;
      arrivals <= 0;
      settles <= 0;
      finished <= '0;
      frame <= 2'd0;
      overdue_cycles <= 0;
    end else begin
      if (beat) begin
        case (frame)
          2'd0: frame <= s_evt_tlast ? 2'd0 : 2'd1;
          default: frame <= s_evt_tlast ? 2'd0 : 2'd2;
        endcase
      end
      framed <= framed_now;
      if (beat && s_evt_tlast) begin
        framed_at[arrivals%BEATS] <= framed_now;
        arrivals <= arrivals + 1;
      end
      for (int index = frontier; index < frontier_next; index++) finished[index%RING] <= 1'b0;
      if (fe_left_done && !(fe_left_index < frontier_next)) finished[fe_left_index%RING] <= 1'b1;
      if (fe_final_done && !(fe_final_index < frontier_next)) finished[fe_final_index%RING] <= 1'b1;
      frontier <= frontier_next;
      if (fe_evt_settled) settles <= settles + 1;
      if (settles < arrivals && framed_at[settles%BEATS] <= frontier && !fe_evt_settled)
        overdue_cycles <= overdue_cycles + 1;
      else overdue_cycles <= 0;
    end
  end

  // Read into a public variable, because Verilator would otherwise keep a
  // sampled copy of the whole record array for the property.
  int unsigned settle_framed /* verilator public_flat_rd */;
  assign settle_framed = framed_at[settles%BEATS];

  settle_has_arrival :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fe_evt_settled |-> settles < arrivals);
  settle_after_effect :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    fe_evt_settled |-> settle_framed <= frontier);
  settle_not_withheld :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) overdue_cycles < SETTLE_LAG);
  finish_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    framed - frontier < RING && arrivals - settles < BEATS);

endmodule

bind mg_frontend mg_frontend_checker #(
    .QUEUE_LIMIT   (SKID_DEPTH),
    .HELD_LIMIT    (SKID_DEPTH + 9),
    .INFLIGHT_LIMIT(INFLIGHT_DEPTH),
    .LOG_LIMIT     (LOG_DEPTH)
) u_frontend_checker (
    .clk(clk),
    .rst_n(rst_n),
    .au_init_done(au_init_done),
    .s_evt_tready(s_evt_tready),
    .fe_op_valid(fe_op_valid),
    .fe_op_pair(fe_op_pair),
    .fe_op_amend(fe_op_amend),
    .fe_op_reuse(fe_op_reuse_q),
    .fe_op_unlink(fe_op_code == LOP_UNLINK),
    .le_fe_grant(le_fe_grant),
    .fe_snap_begin(fe_snap_begin),
    .fe_snap_end(fe_snap_end),
    .fe_log_valid(fe_log_valid),
    .fe_cnt_reject(fe_cnt_reject),
    .fe_queue_level(fe_queue_level),
    .fe_held(fe_held),
    .fe_pend_count(u_results.fe_pend_count),
    .fe_log_count(u_results.fe_log_count),
    .fe_log_booked(u_results.fe_log_booked),
    .fe_log_staged({1'b0, u_results.fe_log_res_q} + {1'b0, u_results.fe_log_head_q}),
    .fe_marker_count(u_results.fe_marker_count),
    .fe_res_mine(u_results.fe_res_mine),
    .fe_res_skip(le_res_status == RES_SKIP),
    .fe_res_second(u_results.fe_res_kind == u_results.KIND_SECOND),
    .fe_skid_write(u_skid_queue.fe_mem_write),
    .fe_skid_full(u_skid_queue.fe_mem_count == SKID_DEPTH - 2),
    .fe_skid_pop(fe_next_take),
    .fe_skid_head_valid(fe_next_valid),
    .s_evt_tvalid(s_evt_tvalid),
    .s_evt_tlast(s_evt_tlast),
    .fe_evt_settled(fe_evt_settled),
    .fe_left_index(fe_r_entry[E_INDEX_LSB+:32]),
    .fe_left_done(fe_r_valid && fe_head_done && !fe_granted),
    .fe_final_index(u_results.fe_pend_head[F_INDEX_LSB+:32]),
    .fe_final_done(u_results.fe_res_mine && u_results.fe_res_kind != u_results.KIND_AMEND_FIRST &&
        u_results.fe_res_kind != u_results.KIND_REUSE_FIRST)
);
