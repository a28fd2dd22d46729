// Bound checker for the list engine
// The assertions sample rst_n synchronously through disable iff, while the
// design uses it as an asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_list_checker #(
    parameter NODE_AW   = 16,
    parameter L0_BITS   = 8,
    parameter L1_BITS   = 6,
    parameter L2_BITS   = 6,
    parameter L3_BITS   = 6,
    parameter POOL_BITS = 6,
    parameter SESS_BITS = 3,
    parameter DATE_BITS = 5,
    parameter WIN_BITS  = 5
) (
    clk,
    rst_n,
    fe_op_valid,
    fe_op_code,
    fe_op_pair,
    fe_op_amend,
    fe_op_list,
    te_op_valid,
    te_op_code,
    te_op_list,
    te_op_chain,
    te_op_chk,
    te_op_chk_lo,
    te_op_chk_hi,
    casc_empty,
    em_op_valid,
    em_op_chain,
    au_op_valid,
    au_hold,
    le_fe_grant,
    le_te_grant,
    le_em_grant,
    le_au_grant,
    le_iss_valid,
    le_iss_src,
    le_iss_code,
    le_iss_list,
    le_iss_class,
    le_res_valid,
    le_res_src,
    le_res_code,
    le_res_status,
    le_res_node,
    le_res_list,
    le_res_head,
    le_res_count,
    le_due_push,
    le_kill_valid,
    le_idle,
    le_ns_next_we,
    le_ns_next_addr,
    le_ns_next_data,
    le_ns_prev_we,
    le_ns_prev_addr,
    le_ns_prev_data,
    le_ns_info_we,
    le_ns_info_addr,
    le_ns_info_data,
    le_st_wr_en,
    le_st_wr_list,
    le_st_wr_entry,
    le_st_co_we,
    le_st_co_reg,
    le_st_co_entry,
    st_co_list,
    stage_valid,
    stage_code,
    stage_node,
    src_p1,
    src_p2,
    raw_next_p2,
    next_dec_p2,
    sbe_dec_p2,
    dbe_dec_p2,
    list_p5,
    class_p5,
    code_p2,
    entry_list_p2,
    next_fwd_p5,
    prev_fwd_p5,
    info_fwd_p5,
    dbe_fwd_p5,
    entry_list_fwd_p5,
    entry_fwd_p5,
    entry_dbe_fwd_p5,
    source_fwd_p5,
    late_info_fwd_p5
);

  // The checker takes the same shared definitions as the design.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;

  // requests and grants
  input logic fe_op_valid;
  input logic [3:0] fe_op_code;
  input logic fe_op_pair;
  input logic fe_op_amend;
  input logic [LIST_W-1:0] fe_op_list;
  input logic te_op_valid;
  input logic [3:0] te_op_code;
  input logic [LIST_W-1:0] te_op_list;
  input logic te_op_chain;
  input logic te_op_chk;
  input logic [LIST_W-1:0] te_op_chk_lo;
  input logic [LIST_W-1:0] te_op_chk_hi;
  input logic casc_empty;
  input logic em_op_valid;
  input logic em_op_chain;
  input logic au_op_valid;
  input logic au_hold;
  input logic le_fe_grant;
  input logic le_te_grant;
  input logic le_em_grant;
  input logic le_au_grant;
  input logic le_iss_valid;
  input logic [1:0] le_iss_src;
  input logic [3:0] le_iss_code;
  input logic [LIST_W-1:0] le_iss_list;
  input logic [CLASS_W-1:0] le_iss_class;

  // results
  input logic le_res_valid;
  input logic [1:0] le_res_src;
  input logic [3:0] le_res_code;
  input logic [2:0] le_res_status;
  input logic [NODE_AW-1:0] le_res_node;
  input logic [LIST_W-1:0] le_res_list;
  input logic [NODE_AW-1:0] le_res_head;
  input logic [COUNT_W-1:0] le_res_count;
  input logic le_due_push;
  input logic le_kill_valid;
  input logic le_idle;

  // writes
  input logic le_ns_next_we;
  input logic [NODE_AW-1:0] le_ns_next_addr;
  input logic [NODE_AW-1:0] le_ns_next_data;
  input logic le_ns_prev_we;
  input logic [NODE_AW-1:0] le_ns_prev_addr;
  input logic [NODE_AW-1:0] le_ns_prev_data;
  input logic le_ns_info_we;
  input logic [NODE_AW-1:0] le_ns_info_addr;
  input logic [INFO_W-1:0] le_ns_info_data;
  input logic le_st_wr_en;
  input logic [LIST_W-1:0] le_st_wr_list;
  input logic [ENTRY_W-1:0] le_st_wr_entry;
  input logic le_st_co_we;
  input logic le_st_co_reg;
  input logic [ENTRY_W-1:0] le_st_co_entry;
  input logic [CO_COUNT*LIST_W-1:0] st_co_list;

  // pipeline internals
  input logic [6:1] stage_valid;
  input logic [5*4-1:0] stage_code;
  input logic [5*NODE_AW-1:0] stage_node;
  input logic [1:0] src_p1;
  input logic [1:0] src_p2;
  input logic [NODE_AW-1:0] raw_next_p2;
  input logic [NODE_AW-1:0] next_dec_p2;
  input logic [2:0] sbe_dec_p2;
  input logic [2:0] dbe_dec_p2;
  input logic [LIST_W-1:0] list_p5;
  input logic [CLASS_W-1:0] class_p5;
  input logic [3:0] code_p2;
  input logic [LIST_W-1:0] entry_list_p2;
  input logic [NODE_AW-1:0] next_fwd_p5;
  input logic [NODE_AW-1:0] prev_fwd_p5;
  input logic [INFO_W-1:0] info_fwd_p5;
  input logic [2:0] dbe_fwd_p5;
  input logic [LIST_W-1:0] entry_list_fwd_p5;
  input logic [ENTRY_W-1:0] entry_fwd_p5;
  input logic entry_dbe_fwd_p5;
  input logic [ENTRY_W-1:0] source_fwd_p5;
  input logic late_info_fwd_p5;

  localparam SB_ENTRIES = SB_DEPTH - 1;

  // Past-valid guards
  logic past_valid;
  int unsigned cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      cycles <= 0;
    end else begin
      past_valid <= 1'b1;
      if (cycles < 8) cycles <= cycles + 1;
    end
  end
  wire past5_valid = (cycles >= 5);

  // Grants
  wire [3:0] grants = {le_au_grant, le_em_grant, le_te_grant, le_fe_grant};

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grants));
  a_grant_fe_valid :
  assert property (@(posedge clk) disable iff (!rst_n) le_fe_grant |-> fe_op_valid);
  a_grant_te_valid :
  assert property (@(posedge clk) disable iff (!rst_n) le_te_grant |-> te_op_valid);
  a_grant_em_valid :
  assert property (@(posedge clk) disable iff (!rst_n) le_em_grant |-> em_op_valid);
  a_grant_au_valid :
  assert property (@(posedge clk) disable iff (!rst_n) le_au_grant |-> au_op_valid);
  a_hold_only_audit :
  assert property (@(posedge clk) disable iff (!rst_n) au_hold |-> !(le_te_grant || le_em_grant));
  a_issue_matches_grant :
  assert property (@(posedge clk) disable iff (!rst_n) le_iss_valid == (grants != 4'b0000));

  // Pair lock
  logic lock;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lock <= 1'b0;
    else if (le_fe_grant) lock <= fe_op_pair;
  end

  // Pair locks met by the audit hold, read by the testbench
  logic [31:0] pair_holds  /* verilator public_flat_rd */;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_holds <= '0;
    else if (lock && au_hold) pair_holds <= pair_holds + 1'b1;
  end

  a_pair_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lock |-> le_fe_grant);
  // The LINK half of a pair is the one other front-end grant under the hold
  a_hold_session_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
    au_hold && le_fe_grant && !lock |-> fe_op_code inside {LOP_CLOSE, LOP_ROLL});
  // The LINK half of a reusing INSERT is a plain LINK, so only an amend's
  // carries the amend flag.
  a_pair_second_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock && le_fe_grant |-> fe_op_code == LOP_LINK && !fe_op_pair);
  a_amend_is_link :
  assert property (@(posedge clk) disable iff (!rst_n)
    le_fe_grant && fe_op_amend |-> fe_op_code == LOP_LINK && !fe_op_pair);

  // Placement bubble
  wire moves_placement = (le_te_grant && (te_op_code inside {LOP_TICK, LOP_ADVANCE, LOP_CHECKIN})) ||
    (le_fe_grant && (fe_op_code inside {LOP_CLOSE, LOP_ROLL}));

  a_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      moves_placement
  ) |-> !le_fe_grant);

  // Range check against our own history of link targets
  logic [SB_ENTRIES-1:0] hist_valid;
  logic [LIST_W-1:0] hist_lo[SB_ENTRIES];
  logic [LIST_W-1:0] hist_hi[SB_ENTRIES];

  function automatic logic [2*LIST_W-1:0] level_below(input logic [LIST_W-1:0] source);
    if (source >= LIST_L3_BASE) return {LIST_W'(LIST_L2_BASE), LIST_W'(LIST_L3_BASE - 1)};
    if (source >= LIST_L2_BASE) return {LIST_W'(LIST_L1_BASE), LIST_W'(LIST_L2_BASE - 1)};
    return {LIST_W'(LIST_L0_BASE), LIST_W'(LIST_L1_BASE - 1)};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= '0;
    end else begin
      for (int age = SB_ENTRIES - 1; age > 0; age--) begin
        hist_valid[age] <= hist_valid[age-1];
        hist_lo[age] <= hist_lo[age-1];
        hist_hi[age] <= hist_hi[age-1];
      end
      hist_valid[0] <= (le_fe_grant && fe_op_code == LOP_LINK) || (le_te_grant && te_op_code == LOP_MOVE);
      if (le_fe_grant) begin
        hist_lo[0] <= fe_op_list;
        hist_hi[0] <= fe_op_list;
      end else begin
        {hist_lo[0], hist_hi[0]} <= level_below(te_op_list);
      end
      if (stage_valid[2] && code_p2 == LOP_MOVE) begin
        hist_lo[2] <= entry_list_p2;
        hist_hi[2] <= entry_list_p2;
      end
    end
  end

  logic range_busy;
  always_comb begin
    range_busy = 1'b0;
    for (int age = 0; age < SB_ENTRIES; age++) begin
      if (hist_valid[age] && hist_lo[age] <= te_op_chk_hi && hist_hi[age] >= te_op_chk_lo)
        range_busy = 1'b1;
    end
  end

  a_range_check :
  assert property (@(posedge clk) disable iff (!rst_n) le_te_grant && te_op_chk |-> !range_busy);

  // Some eligible requestor is always granted
  wire te_eligible = te_op_valid && !(te_op_chk && range_busy) && !(te_op_code == LOP_CHECKIN && !casc_empty);
  wire any_ready = fe_op_valid || te_eligible || em_op_valid || au_op_valid;
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && !au_hold && !lock && !$past(
      moves_placement
  ) && any_ready |-> grants != 4'b0000);

  // S2 node decode
  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (sbe_dec_p2 & dbe_dec_p2) == 3'b000);
  a_raw_next_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !sbe_dec_p2[NS_NEXT] && !dbe_dec_p2[NS_NEXT] |-> raw_next_p2 == next_dec_p2);

  // Requestor chain rule
  wire [3:0] code_p1 = stage_code[0+:4];
  wire drain_p1 = stage_valid[1] && (code_p1 inside {LOP_POP, LOP_MOVE});
  a_chain_te_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) te_op_valid && te_op_chain |-> !(drain_p1 && src_p1 == SRC_TE));
  a_chain_em_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) em_op_valid && em_op_chain |-> !(drain_p1 && src_p1 == SRC_EM));

  // Chained head is the raw next word of the requestor's previous POP or MOVE
  wire drain_p2 = stage_valid[2] && (code_p2 inside {LOP_POP, LOP_MOVE});
  logic [NODE_AW-1:0] chain_te;
  logic [NODE_AW-1:0] chain_em;
  always_ff @(posedge clk) begin
    if (drain_p2 && src_p2 == SRC_TE) chain_te <= raw_next_p2;
    if (drain_p2 && src_p2 == SRC_EM) chain_em <= raw_next_p2;
  end
  wire [NODE_AW-1:0] expect_te = (drain_p2 && src_p2 == SRC_TE) ? raw_next_p2 : chain_te;
  wire [NODE_AW-1:0] expect_em = (drain_p2 && src_p2 == SRC_EM) ? raw_next_p2 : chain_em;
  wire [NODE_AW-1:0] node_p1 = stage_node[0+:NODE_AW];

  a_chain_te_node :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      le_te_grant && te_op_chain
  ) |-> node_p1 == $past(
      expect_te
  ));
  a_chain_em_node :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      le_em_grant && em_op_chain
  ) |-> node_p1 == $past(
      expect_em
  ));

  // One operation per stage, advancing every cycle in order
  for (genvar stage = 2; stage <= 5; stage++) begin : g_stage
    a_stage_advance :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> stage_valid[stage] == $past(
        stage_valid[stage-1]
    ) && stage_code[(stage-1)*4+:4] == $past(
        stage_code[(stage-2)*4+:4]
    ) && stage_node[(stage-1)*NODE_AW+:NODE_AW] == $past(
        stage_node[(stage-2)*NODE_AW+:NODE_AW]
    ));
  end
  a_stage_p6 :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> stage_valid[6] == $past(
      stage_valid[5]
  ));
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n) past5_valid |-> le_res_valid == $past(
      le_iss_valid, 5
  ) && (!le_res_valid || (le_res_src == $past(
      le_iss_src, 5
  ) && le_res_code == $past(
      le_iss_code, 5
  ))));
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) le_idle == (stage_valid == 6'b0));
  a_kill_unlink :
  assert property (@(posedge clk) disable iff (!rst_n) le_kill_valid |-> le_res_valid && le_res_code == LOP_UNLINK);
  a_push_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    le_due_push |-> le_res_valid && le_res_code inside {LOP_TICK, LOP_PUSH});
  a_push_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    le_res_valid && le_res_code == LOP_PUSH |-> le_due_push);

  // Shadow of the node words and list values, from the write ports
  logic [NODE_AW-1:0] shadow_next[NODE_COUNT];
  logic [NODE_AW-1:0] shadow_prev[NODE_COUNT];
  logic [INFO_W-1:0] shadow_info[NODE_COUNT];
  logic [ENTRY_W-1:0] shadow_entry[LIST_COUNT];
  logic known_next[NODE_COUNT];
  logic known_prev[NODE_COUNT];
  logic known_info[NODE_COUNT];
  logic known_entry[LIST_COUNT];
  wire [LIST_W-1:0] co_write_list = st_co_list[le_st_co_reg*LIST_W+:LIST_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int node = 0; node < NODE_COUNT; node++) begin
        known_next[node] <= 1'b0;
        known_prev[node] <= 1'b0;
        known_info[node] <= 1'b0;
      end
      for (int list = 0; list < LIST_COUNT; list++) known_entry[list] <= 1'b0;
    end else begin
      if (le_ns_next_we) begin
        shadow_next[le_ns_next_addr] <= le_ns_next_data;
        known_next[le_ns_next_addr]  <= 1'b1;
      end
      if (le_ns_prev_we) begin
        shadow_prev[le_ns_prev_addr] <= le_ns_prev_data;
        known_prev[le_ns_prev_addr]  <= 1'b1;
      end
      if (le_ns_info_we) begin
        shadow_info[le_ns_info_addr] <= le_ns_info_data;
        known_info[le_ns_info_addr]  <= 1'b1;
      end
      if (le_st_wr_en) begin
        shadow_entry[le_st_wr_list] <= le_st_wr_entry;
        known_entry[le_st_wr_list]  <= 1'b1;
      end
      if (le_st_co_we) begin
        shadow_entry[co_write_list] <= le_st_co_entry;
      end
    end
  end

  // Values after every older write, the one at S6 now included
  function automatic logic [NODE_AW-1:0] now_next(input logic [NODE_AW-1:0] node);
    return (le_ns_next_we && le_ns_next_addr == node) ? le_ns_next_data : shadow_next[node];
  endfunction
  function automatic logic [NODE_AW-1:0] now_prev(input logic [NODE_AW-1:0] node);
    return (le_ns_prev_we && le_ns_prev_addr == node) ? le_ns_prev_data : shadow_prev[node];
  endfunction
  function automatic logic [INFO_W-1:0] now_info(input logic [NODE_AW-1:0] node);
    return (le_ns_info_we && le_ns_info_addr == node) ? le_ns_info_data : shadow_info[node];
  endfunction
  function automatic logic [ENTRY_W-1:0] now_entry(input logic [LIST_W-1:0] list);
    if (le_st_wr_en && le_st_wr_list == list) return le_st_wr_entry;
    if (le_st_co_we && co_write_list == list) return le_st_co_entry;
    return shadow_entry[list];
  endfunction

  wire [NODE_AW-1:0] node_p5 = stage_node[4*NODE_AW+:NODE_AW];
  wire [3:0] code_p5 = stage_code[4*4+:4];
  wire reads_node_p5 = stage_valid[5] &&
    (code_p5 inside {LOP_LINK, LOP_UNLINK, LOP_POP, LOP_MOVE, LOP_SCRUB});
  wire reads_entry_p5 = stage_valid[5] && (code_p5 inside {LOP_LINK, LOP_UNLINK, LOP_MOVE, LOP_TICK,
    LOP_CLOSE, LOP_PUSH, LOP_CHECKOUT, LOP_SCRUB});
  wire reads_source_p5 = stage_valid[5] && (code_p5 inside {LOP_POP, LOP_MOVE, LOP_CHECKIN});

  // Shadow words at S5
  // Every shadow word a property depends on is read into its own public
  // variable. Verilator would otherwise fold the read into the property and
  // keep a sampled copy of the whole shadow array, which it refreshes every
  // cycle.
  wire known_next_p5 /* verilator public_flat_rd */ = known_next[node_p5];
  wire known_prev_p5 /* verilator public_flat_rd */ = known_prev[node_p5];
  wire known_info_p5 /* verilator public_flat_rd */ = known_info[node_p5];
  wire known_entry_fwd_p5 /* verilator public_flat_rd */ = known_entry[entry_list_fwd_p5];
  wire known_source_p5 /* verilator public_flat_rd */ = known_entry[list_p5];
  wire [NODE_AW-1:0] next_now /* verilator public_flat_rd */ = now_next(node_p5);
  wire [NODE_AW-1:0] prev_now /* verilator public_flat_rd */ = now_prev(node_p5);
  wire [INFO_W-1:0] info_now /* verilator public_flat_rd */ = now_info(node_p5);
  wire [ENTRY_W-1:0] entry_fwd_now /* verilator public_flat_rd */ = now_entry(entry_list_fwd_p5);
  wire [ENTRY_W-1:0] source_now /* verilator public_flat_rd */ = now_entry(list_p5);
  wire info_sure_p5 = known_info_p5 && !dbe_fwd_p5[NS_INFO];

  // Forwarding
  a_forward_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    reads_node_p5 && known_next_p5 && !dbe_fwd_p5[NS_NEXT] |-> next_fwd_p5 == next_now);
  a_forward_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
    reads_node_p5 && known_prev_p5 && !dbe_fwd_p5[NS_PREV] |-> prev_fwd_p5 == prev_now);
  a_forward_info :
  assert property (@(posedge clk) disable iff (!rst_n)
    reads_node_p5 && info_sure_p5 |-> info_fwd_p5 == info_now);
  a_forward_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    reads_entry_p5 && known_entry_fwd_p5 && !entry_dbe_fwd_p5 |-> entry_fwd_p5 == entry_fwd_now);
  a_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    reads_source_p5 && known_source_p5 |-> source_fwd_p5 == source_now);
  a_unlink_follows_node :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid[5] && code_p5 == LOP_UNLINK && info_sure_p5 |->
      entry_list_fwd_p5 == info_now[INFO_LIST_LSB+:LIST_W]);

  // Expected-head rule. Only head, count, state and list take part.
  wire head_holds = source_now[ENTRY_HEAD_LSB+:NODE_AW] == node_p5 &&
    source_now[ENTRY_COUNT_LSB+:COUNT_W] != 0 &&
    info_now[INFO_STATE_LSB+:STATE_W] == NODE_LINKED && info_now[INFO_LIST_LSB+:LIST_W] == list_p5;
  wire drain_p5 = stage_valid[5] && (code_p5 inside {LOP_POP, LOP_MOVE}) && known_source_p5 && info_sure_p5;

  a_head_ok :
  assert property (@(posedge clk) disable iff (!rst_n) drain_p5 && le_res_status == RES_OK |-> head_holds);
  a_head_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_p5 && le_res_status == RES_MISMATCH |-> !head_holds || (code_p5 == LOP_MOVE && late_info_fwd_p5));
  a_mismatch_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_p5 && le_res_status == RES_MISMATCH |->
      le_res_head == source_now[ENTRY_HEAD_LSB+:NODE_AW] && le_res_count == source_now[ENTRY_COUNT_LSB+:COUNT_W]);
  // A SCRUB rewrites only its own node and list, and changes nothing there
  // but the mark and, at the tail, the polarity.
  wire scrub_p5 = stage_valid[5] && code_p5 == LOP_SCRUB;
  wire [INFO_W-1:0] mark_mask = INFO_W'(1) << INFO_MARK_BIT;
  wire [ENTRY_W-1:0] polarity_mask = ENTRY_W'(1) << ENTRY_POLARITY_BIT;

  a_scrub_quiet_unless_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && $past(scrub_p5 && le_res_status != RES_OK) |->
      !(le_ns_next_we || le_ns_prev_we || le_ns_info_we || le_st_wr_en || le_st_co_we));
  a_scrub_own_node :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && $past(scrub_p5) && (le_ns_next_we || le_ns_prev_we || le_ns_info_we) |->
      le_ns_next_addr == $past(node_p5) && le_ns_prev_addr == $past(node_p5) &&
      le_ns_info_addr == $past(node_p5));
  a_scrub_own_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && $past(scrub_p5) && le_st_wr_en |-> le_st_wr_list == $past(list_p5) && !le_st_co_we);
  a_scrub_info_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && $past(scrub_p5 && info_sure_p5) && le_ns_info_we |->
      (le_ns_info_data & ~mark_mask) == ($past(info_fwd_p5) & ~mark_mask));
  a_scrub_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && $past(scrub_p5 && !entry_dbe_fwd_p5) && le_st_wr_en |->
      (le_st_wr_entry & ~polarity_mask) == ($past(entry_fwd_p5) & ~polarity_mask));
  // Only the start step of a walk inverts the polarity.
  a_scrub_polarity :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && $past(scrub_p5 && !entry_dbe_fwd_p5) && le_st_wr_en |->
      le_st_wr_entry[ENTRY_POLARITY_BIT] ==
        ($past(entry_fwd_p5[ENTRY_POLARITY_BIT]) ^ $past(class_p5 == SCRUB_START)));
  a_scrub_node_words_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && $past(scrub_p5 && class_p5 != SCRUB_NODE) |->
      !(le_ns_next_we || le_ns_prev_we || le_ns_info_we));

  // Scrubber walk length
  // A walk takes at most 2N + 1 steps, N being the count that its start step
  // found. The steps of one walk are those issued on its list in a row, and
  // before its start step is back only the start step itself counts.
  wire scrub_issue = le_iss_valid && le_iss_src == SRC_AU && le_iss_code == LOP_SCRUB;
  wire scrub_back = le_res_valid && le_res_src == SRC_AU && le_res_code == LOP_SCRUB;
  logic [LIST_W-1:0] walk_list;
  logic walk_known;
  logic [COUNT_W-1:0] walk_length;
  logic [COUNT_W+1:0] walk_steps;
  logic [CLASS_W-1:0] walk_step_class;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_list <= '0;
      walk_known <= 1'b0;
      walk_length <= '0;
      walk_steps <= '0;
      walk_step_class <= '0;
    end else if (au_hold) begin
      walk_known <= 1'b0;
      walk_steps <= '0;
    end else begin
      if (scrub_issue) begin
        walk_step_class <= le_iss_class;
        if (walk_steps == '0 || le_iss_list != walk_list) begin
          walk_list <= le_iss_list;
          walk_known <= 1'b0;
          walk_steps <= 1;
        end else begin
          walk_steps <= walk_steps + 1'b1;
        end
      end
      if (scrub_back && le_res_status == RES_OK && walk_step_class == SCRUB_START) begin
        walk_known <= 1'b1;
        walk_length <= le_res_count;
      end
    end
  end

  a_scrub_walk_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid |-> walk_steps <= (walk_known ? 2 * walk_length + 1 : 1));

  a_link_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && $past(stage_valid[5] && (code_p5 inside {LOP_LINK, LOP_MOVE}) && !entry_dbe_fwd_p5) &&
      le_ns_info_we |-> le_ns_info_data[INFO_MARK_BIT] == $past(entry_fwd_p5[ENTRY_POLARITY_BIT]));

  a_drain_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    le_res_valid && le_res_code == LOP_POP |-> le_res_list == list_p5 && le_res_node == node_p5);

endmodule

bind mg_list_engine mg_list_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_list_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fe_op_valid(fe_op_valid),
    .fe_op_code(fe_op_code),
    .fe_op_pair(fe_op_pair),
    .fe_op_amend(fe_op_amend),
    .fe_op_list(fe_op_list),
    .te_op_valid(te_op_valid),
    .te_op_code(te_op_code),
    .te_op_list(te_op_list),
    .te_op_chain(te_op_chain),
    .te_op_chk(te_op_chk),
    .te_op_chk_lo(te_op_chk_lo),
    .te_op_chk_hi(te_op_chk_hi),
    .casc_empty(le_casc_empty),
    .em_op_valid(em_op_valid),
    .em_op_chain(em_op_chain),
    .au_op_valid(au_op_valid),
    .au_hold(au_hold),
    .le_fe_grant(le_fe_grant),
    .le_te_grant(le_te_grant),
    .le_em_grant(le_em_grant),
    .le_au_grant(le_au_grant),
    .le_iss_valid(le_iss_valid),
    .le_iss_src(le_iss_src),
    .le_iss_code(le_iss_code),
    .le_iss_list(le_iss_list),
    .le_iss_class(le_iss_class),
    .le_res_valid(le_res_valid),
    .le_res_src(le_res_src),
    .le_res_code(le_res_code),
    .le_res_status(le_res_status),
    .le_res_node(le_res_node),
    .le_res_list(le_res_list),
    .le_res_head(le_res_head),
    .le_res_count(le_res_count),
    .le_due_push(le_due_push),
    .le_kill_valid(le_kill_valid),
    .le_idle(le_idle),
    .le_ns_next_we(le_ns_next_we),
    .le_ns_next_addr(le_ns_next_addr),
    .le_ns_next_data(le_ns_next_data),
    .le_ns_prev_we(le_ns_prev_we),
    .le_ns_prev_addr(le_ns_prev_addr),
    .le_ns_prev_data(le_ns_prev_data),
    .le_ns_info_we(le_ns_info_we),
    .le_ns_info_addr(le_ns_info_addr),
    .le_ns_info_data(le_ns_info_data),
    .le_st_wr_en(le_st_wr_en),
    .le_st_wr_list(le_st_wr_list),
    .le_st_wr_entry(le_st_wr_entry),
    .le_st_co_we(le_st_co_we),
    .le_st_co_reg(le_st_co_reg),
    .le_st_co_entry(le_st_co_entry),
    .st_co_list(st_co_list),
    .stage_valid({
      u_pipe.le_valid_s6,
      u_pipe.le_valid_s5,
      u_pipe.le_valid_s4,
      u_pipe.le_valid_s3,
      u_pipe.le_valid_s2,
      u_pipe.le_valid_s1
    }),
    .stage_code({u_pipe.le_code_s5, u_pipe.le_code_s4, u_pipe.le_code_s3, u_pipe.le_code_s2, u_pipe.le_code_s1}),
    .stage_node({u_pipe.le_node_s5, u_pipe.le_node_s4, u_pipe.le_node_s3, u_pipe.le_node_s2, u_pipe.le_node_s1}),
    .src_p1(u_pipe.u_stage_regs.le_src_s1),
    .src_p2(u_pipe.le_src_s2),
    .raw_next_p2(ns_next_code[NODE_AW-1:0]),
    .next_dec_p2(u_pipe.u_node_correct.le_next_dec_s2),
    .sbe_dec_p2(u_pipe.u_node_correct.le_sbe_dec_s2),
    .dbe_dec_p2(u_pipe.u_node_correct.le_dbe_dec_s2),
    .list_p5(u_pipe.le_list_s5),
    .class_p5(u_pipe.le_class_s5),
    .code_p2(u_pipe.le_code_s2),
    .entry_list_p2(u_pipe.le_entry_list_s2),
    .next_fwd_p5(u_pipe.le_next_fwd_s5),
    .prev_fwd_p5(u_pipe.le_prev_fwd_s5),
    .info_fwd_p5(u_pipe.le_info_fwd_s5),
    .dbe_fwd_p5(u_pipe.le_dbe_fwd_s5),
    .entry_list_fwd_p5(u_pipe.le_entry_list_fwd_s5),
    .entry_fwd_p5(u_pipe.le_entry_fwd_s5),
    .entry_dbe_fwd_p5(u_pipe.le_entry_dbe_fwd_s5),
    .source_fwd_p5(u_pipe.le_source_fwd_s5),
    .late_info_fwd_p5(u_pipe.le_late_info_fwd_s5)
);
