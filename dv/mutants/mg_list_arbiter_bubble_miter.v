// One front end drives the arbiter and its mutated copy with the grants of
// the original, so the two designs stay in step while the grants agree.

module mg_list_arbiter_miter (
    input clk,
    input rst_n,
    input s_evt_tvalid,
    input [63:0] s_evt_tdata,
    input s_evt_tlast,
    input [44:0] te_now_tick,
    input [63:0] te_edge_ns,
    input [44:0] te_cur,
    input [36:0] te_f0,
    input [30:0] te_f1,
    input [24:0] te_f2,
    input [7:0] ss_open,
    input [71:0] ss_bucket_list,
    input [287:0] ss_ring_list,
    input [15:0] ss_date,
    input [6:0] ss_pool_free,
    input [7:0] ss_bucket_drained,
    input ss_overdue_valid,
    input [8:0] ss_overdue_list,
    input [7:0] ss_reopen_valid,
    input [127:0] ss_reopen_age,
    input [7:0] ss_prev_valid,
    input [71:0] ss_prev_list,
    input [7:0] ss_prev_dated,
    input [127:0] ss_prev_age,
    input [255:0] em_l0_queued,
    input rg_enable,
    input au_init_done,
    input au_recovering,
    input au_rebuild_ready,
    input au_snapshot,
    input au_pipe_wait,
    input le_res_valid,
    input [1:0] le_res_src,
    input [2:0] le_res_status,
    input te_op_valid,
    input [3:0] te_op_code,
    input te_op_first,
    input te_op_chk,
    input em_op_valid,
    input em_op_first,
    input au_op_valid,
    input au_op_guard,
    input au_hold,
    input le_sb_hit,
    input casc_empty
);

  wire s_evt_tready;
  wire fe_op_valid;
  wire [3:0] fe_op_code;
  wire [15:0] fe_op_node;
  wire [7:0] fe_op_gen;
  wire [8:0] fe_op_list;
  wire [1:0] fe_op_class;
  wire [25:0] fe_op_key;
  wire fe_op_pair;
  wire fe_op_amend;
  wire [7:0] fe_op_arrived;
  wire fe_urgent;
  wire fe_near_full;
  wire fe_snap_begin;
  wire fe_snap_end;
  wire fe_log_valid;
  wire [4:0] fe_log_code;
  wire [3:0] fe_log_opcode;
  wire [1:0] fe_log_class;
  wire [2:0] fe_log_session;
  wire [7:0] fe_log_gen;
  wire [15:0] fe_log_handle;
  wire [15:0] fe_log_date;
  wire [31:0] fe_log_index;
  wire fe_cnt_event;
  wire fe_cnt_reject;
  wire fe_cnt_stale;
  wire [4:0] fe_skid_level;
  wire fe_evt_settled;
  wire fe_r_session_op;
  wire fe_r_valid;
  wire fe_r_issue, fe_r_reject, fe_r_snap_begin, fe_r_snap_end;
  wire [3:0] fe_r_opcode;
  wire gold_fe_grant, gold_te_grant, gold_em_grant, gold_au_grant;
  wire gold_pair_lock, gold_bubble, gold_fe_last;
  wire gate_fe_grant, gate_te_grant, gate_em_grant, gate_au_grant;
  wire gate_pair_lock, gate_bubble, gate_fe_last;

  // the front end sees the grant of the original arbiter
  mg_frontend front (
      .clk(clk),
      .rst_n(rst_n),
      .s_evt_tvalid(s_evt_tvalid),
      .s_evt_tdata(s_evt_tdata),
      .s_evt_tlast(s_evt_tlast),
      .te_now_tick(te_now_tick),
      .te_edge_ns(te_edge_ns),
      .te_cur(te_cur),
      .te_f0(te_f0),
      .te_f1(te_f1),
      .te_f2(te_f2),
      .ss_open(ss_open),
      .ss_bucket_list(ss_bucket_list),
      .ss_ring_list(ss_ring_list),
      .ss_date(ss_date),
      .ss_pool_free(ss_pool_free),
      .ss_bucket_drained(ss_bucket_drained),
      .ss_overdue_valid(ss_overdue_valid),
      .ss_overdue_list(ss_overdue_list),
      .ss_reopen_valid(ss_reopen_valid),
      .ss_reopen_age(ss_reopen_age),
      .ss_prev_valid(ss_prev_valid),
      .ss_prev_list(ss_prev_list),
      .ss_prev_dated(ss_prev_dated),
      .ss_prev_age(ss_prev_age),
      .em_l0_queued(em_l0_queued),
      .rg_enable(rg_enable),
      .au_init_done(au_init_done),
      .au_recovering(au_recovering),
      .au_rebuild_ready(au_rebuild_ready),
      .au_snapshot(au_snapshot),
      .au_pipe_wait(au_pipe_wait),
      .le_res_valid(le_res_valid),
      .le_res_src(le_res_src),
      .le_res_status(le_res_status),
      .le_fe_grant(gold_fe_grant),
      .s_evt_tready(s_evt_tready),
      .fe_op_valid(fe_op_valid),
      .fe_op_code(fe_op_code),
      .fe_op_node(fe_op_node),
      .fe_op_gen(fe_op_gen),
      .fe_op_list(fe_op_list),
      .fe_op_class(fe_op_class),
      .fe_op_key(fe_op_key),
      .fe_op_pair(fe_op_pair),
      .fe_op_amend(fe_op_amend),
      .fe_op_arrived(fe_op_arrived),
      .fe_urgent(fe_urgent),
      .fe_near_full(fe_near_full),
      .fe_snap_begin(fe_snap_begin),
      .fe_snap_end(fe_snap_end),
      .fe_log_valid(fe_log_valid),
      .fe_log_code(fe_log_code),
      .fe_log_opcode(fe_log_opcode),
      .fe_log_class(fe_log_class),
      .fe_log_session(fe_log_session),
      .fe_log_gen(fe_log_gen),
      .fe_log_handle(fe_log_handle),
      .fe_log_date(fe_log_date),
      .fe_log_index(fe_log_index),
      .fe_cnt_event(fe_cnt_event),
      .fe_cnt_reject(fe_cnt_reject),
      .fe_cnt_stale(fe_cnt_stale),
      .fe_skid_level(fe_skid_level),
      .fe_evt_settled(fe_evt_settled),
      .fe_r_session_op(fe_r_session_op),
      .fe_r_valid(fe_r_valid),
      .fe_r_issue(fe_r_issue),
      .fe_r_reject(fe_r_reject),
      .fe_r_snap_begin(fe_r_snap_begin),
      .fe_r_snap_end(fe_r_snap_end),
      .fe_r_opcode(fe_r_opcode)
  );

  mg_list_arbiter_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .fe_op_valid(fe_op_valid),
      .fe_op_code(fe_op_code),
      .fe_op_pair(fe_op_pair),
      .fe_urgent(fe_urgent),
      .fe_near_full(fe_near_full),
      .te_op_valid(te_op_valid),
      .te_op_code(te_op_code),
      .te_op_first(te_op_first),
      .te_op_chk(te_op_chk),
      .em_op_valid(em_op_valid),
      .em_op_first(em_op_first),
      .au_op_valid(au_op_valid),
      .au_op_guard(au_op_guard),
      .au_hold(au_hold),
      .le_sb_hit(le_sb_hit),
      .le_casc_empty(casc_empty),
      .le_fe_grant(gold_fe_grant),
      .le_te_grant(gold_te_grant),
      .le_em_grant(gold_em_grant),
      .le_au_grant(gold_au_grant),
      .le_pair_lock(gold_pair_lock),
      .le_bubble(gold_bubble),
      .le_fe_last(gold_fe_last)
  );

  mg_list_arbiter_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .fe_op_valid(fe_op_valid),
      .fe_op_code(fe_op_code),
      .fe_op_pair(fe_op_pair),
      .fe_urgent(fe_urgent),
      .fe_near_full(fe_near_full),
      .te_op_valid(te_op_valid),
      .te_op_code(te_op_code),
      .te_op_first(te_op_first),
      .te_op_chk(te_op_chk),
      .em_op_valid(em_op_valid),
      .em_op_first(em_op_first),
      .au_op_valid(au_op_valid),
      .au_op_guard(au_op_guard),
      .au_hold(au_hold),
      .le_sb_hit(le_sb_hit),
      .le_casc_empty(casc_empty),
      .le_fe_grant(gate_fe_grant),
      .le_te_grant(gate_te_grant),
      .le_em_grant(gate_em_grant),
      .le_au_grant(gate_au_grant),
      .le_pair_lock(gate_pair_lock),
      .le_bubble(gate_bubble),
      .le_fe_last(gate_fe_last)
  );

  // reset in the first cycle, then free
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;

  always @* begin
    if (init) assume (!rst_n);
    if (!init) begin
      assert (gold_fe_grant == gate_fe_grant);
      assert (gold_te_grant == gate_te_grant);
      assert (gold_em_grant == gate_em_grant);
      assert (gold_au_grant == gate_au_grant);
      assert (gold_pair_lock == gate_pair_lock);
      assert (gold_fe_last == gate_fe_last);

      // The bubbles differ only after a CLOSE or ROLL of the front end, which
      // offers nothing in the next cycle because it decides its next entry again.
      if (gold_bubble != gate_bubble) assert (!fe_op_valid);

      // Op register of the front end in step with its entry. Opcodes 1, 4,
      // 5 and 6 are INSERT, AMEND, CLOSE and ROLL, list operations 6 and 7
      // are CLOSE and ROLL. A pair is an AMEND or a reusing INSERT.
      if (fe_op_valid) assert (fe_r_valid);
      assert ({2'b0, fe_r_issue} + fe_r_reject + fe_r_snap_begin + fe_r_snap_end <= 3'd1);
      if (fe_r_issue | fe_r_reject | fe_r_snap_begin | fe_r_snap_end) assert (fe_r_valid);
      if (fe_r_valid) begin
        assert (fe_r_session_op == (fe_r_opcode == 4'd5 || fe_r_opcode == 4'd6));
        if (fe_op_code == 4'd6 || fe_op_code == 4'd7) assert (fe_r_opcode == 4'd5 || fe_r_opcode == 4'd6);
        if (fe_op_pair) assert (fe_r_opcode == 4'd4 || fe_r_opcode == 4'd1);
      end
    end
  end

endmodule
