// List operation execute stage.
// At P5 every node word and list entry of the operation is final, so we make
// the operation's decision here and build its write record for P6, its result
// and its due-queue and emitter side effects. An operation that fails its
// check or meets an uncorrectable word it needs writes nothing at all.
module mg_list_execute (
    valid_p5,
    src_p5,
    code_p5,
    node_p5,
    gen_p5,
    list_p5,
    class_p5,
    key_p5,
    pair_p5,
    amend_p5,
    pair_ok,
    next_p5,
    prev_p5,
    info_p5,
    word_sbe_p5,
    word_dbe_p5,
    late_info_p5,
    entry_list_p5,
    entry_p5,
    entry_sbe_p5,
    entry_dbe_p5,
    source_entry_p5,
    clear_held_p5,
    clear_reg_p5,
    em_q_live,
    au_scrub_live,
    au_walk_prev,
    au_walk_prev_valid,
    au_walk_mark,
    next_we_p5,
    next_addr_p5,
    next_data_p5,
    prev_we_p5,
    prev_addr_p5,
    prev_data_p5,
    info_we_p5,
    info_addr_p5,
    info_data_p5,
    st_en_p5,
    st_list_p5,
    st_entry_p5,
    st_kind_p5,
    st_reg_p5,
    co_we_p5,
    co_reg_p5,
    co_list_p5,
    co_entry_p5,
    status_p5,
    res_list_p5,
    res_head_p5,
    res_count_p5,
    res_gen_p5,
    res_class_p5,
    res_key_p5,
    res_last_p5,
    res_mark_p5,
    walk_unlink_p5,
    walk_checkout_p5,
    walk_mark_p5,
    walk_head_p5,
    walk_tail_p5,
    due_push_p5,
    kill_valid_p5,
    corrected_p5,
    uncorrectable_p5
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

  input valid_p5;
  input [SRC_W-1:0] src_p5;
  input [LOP_W-1:0] code_p5;
  input [NODE_AW-1:0] node_p5;
  input [GEN_W-1:0] gen_p5;
  input [LIST_W-1:0] list_p5;
  input [CLASS_W-1:0] class_p5;
  input [KEY_W-1:0] key_p5;
  input pair_p5;
  input amend_p5;
  input pair_ok;
  input [NODE_AW-1:0] next_p5;
  input [NODE_AW-1:0] prev_p5;
  input [INFO_W-1:0] info_p5;
  input [2:0] word_sbe_p5;
  input [2:0] word_dbe_p5;
  input late_info_p5;
  input [LIST_W-1:0] entry_list_p5;
  input [ENTRY_W-1:0] entry_p5;
  input entry_sbe_p5;
  input entry_dbe_p5;
  input [ENTRY_W-1:0] source_entry_p5;
  input clear_held_p5;
  input clear_reg_p5;
  input em_q_live;
  input au_scrub_live;
  input [NODE_AW-1:0] au_walk_prev;
  input au_walk_prev_valid;
  input au_walk_mark;
  output next_we_p5;
  output [NODE_AW-1:0] next_addr_p5;
  output [NODE_AW-1:0] next_data_p5;
  output prev_we_p5;
  output [NODE_AW-1:0] prev_addr_p5;
  output [NODE_AW-1:0] prev_data_p5;
  output info_we_p5;
  output [NODE_AW-1:0] info_addr_p5;
  output reg [INFO_W-1:0] info_data_p5;
  output st_en_p5;
  output [LIST_W-1:0] st_list_p5;
  output reg [ENTRY_W-1:0] st_entry_p5;
  output reg [1:0] st_kind_p5;
  output st_reg_p5;
  output co_we_p5;
  output co_reg_p5;
  output [LIST_W-1:0] co_list_p5;
  output [ENTRY_W-1:0] co_entry_p5;
  output reg [RES_W-1:0] status_p5;
  output [LIST_W-1:0] res_list_p5;
  output [NODE_AW-1:0] res_head_p5;
  output [COUNT_W-1:0] res_count_p5;
  output [GEN_W-1:0] res_gen_p5;
  output [CLASS_W-1:0] res_class_p5;
  output [KEY_W-1:0] res_key_p5;
  output res_last_p5;
  output res_mark_p5;
  output walk_unlink_p5;
  output walk_checkout_p5;
  output walk_mark_p5;
  output walk_head_p5;
  output walk_tail_p5;
  output due_push_p5;
  output kill_valid_p5;
  output corrected_p5;
  output uncorrectable_p5;

  // Entry builder
  function [ENTRY_W-1:0] make_entry;
    input [NODE_AW-1:0] head;
    input [NODE_AW-1:0] tail;
    input [COUNT_W-1:0] count;
    input polarity;
    begin
      make_entry = {ENTRY_W{1'b0}};
      make_entry[ENTRY_HEAD_LSB+:NODE_AW] = head;
      make_entry[ENTRY_TAIL_LSB+:NODE_AW] = tail;
      make_entry[ENTRY_COUNT_LSB+:COUNT_W] = count;
      make_entry[ENTRY_POLARITY_BIT] = polarity;
    end
  endfunction

  // Operation decode
  wire is_link = valid_p5 & (code_p5 == LOP_LINK);
  wire is_unlink = valid_p5 & (code_p5 == LOP_UNLINK);
  wire is_pop = valid_p5 & (code_p5 == LOP_POP);
  wire is_move = valid_p5 & (code_p5 == LOP_MOVE);
  wire is_tick = valid_p5 & (code_p5 == LOP_TICK);
  wire is_close = valid_p5 & (code_p5 == LOP_CLOSE);
  wire is_push = valid_p5 & (code_p5 == LOP_PUSH);
  wire is_checkout = valid_p5 & (code_p5 == LOP_CHECKOUT);
  wire is_checkin = valid_p5 & (code_p5 == LOP_CHECKIN);
  wire is_clear = valid_p5 & (code_p5 == LOP_CLEAR);
  wire is_scrub = valid_p5 & (code_p5 == LOP_SCRUB);
  wire is_drain = is_pop | is_move;
  wire node_op = is_link | is_unlink | is_drain | is_clear;
  wire source_reg = (src_p5 == SRC_TE) ? (CO_CASC != 0) : (CO_EMIT != 0);

  // Node info fields
  wire [STATE_W-1:0] state = info_p5[INFO_STATE_LSB+:STATE_W];
  wire [LIST_W-1:0] info_list = info_p5[INFO_LIST_LSB+:LIST_W];
  wire [GEN_W-1:0] info_gen = info_p5[INFO_GEN_LSB+:GEN_W];

  // Entry fields
  wire [NODE_AW-1:0] head = entry_p5[ENTRY_HEAD_LSB+:NODE_AW];
  wire [NODE_AW-1:0] tail = entry_p5[ENTRY_TAIL_LSB+:NODE_AW];
  wire [COUNT_W-1:0] count = entry_p5[ENTRY_COUNT_LSB+:COUNT_W];
  wire [NODE_AW-1:0] source_head = source_entry_p5[ENTRY_HEAD_LSB+:NODE_AW];
  wire [NODE_AW-1:0] source_tail = source_entry_p5[ENTRY_TAIL_LSB+:NODE_AW];
  wire [COUNT_W-1:0] source_count = source_entry_p5[ENTRY_COUNT_LSB+:COUNT_W];
  wire polarity = entry_p5[ENTRY_POLARITY_BIT];
  wire source_polarity = source_entry_p5[ENTRY_POLARITY_BIT];
  wire list_empty = (count == {COUNT_W{1'b0}});
  wire list_last = (count == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire source_empty = (source_count == {COUNT_W{1'b0}});
  wire source_last = (source_count == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire is_head = (head == node_p5);
  wire is_tail = (tail == node_p5);

  // Node checks
  wire gen_match = (info_gen == gen_p5);
  wire linked_match = (state == NODE_LINKED) & gen_match;
  wire popped_match = (src_p5 == SRC_FE) & (state == NODE_POPPED) & gen_match;

  // A MOVE whose info word changed after P2 was steered by a stale key, so it
  // is refused and its sequencer reissues it.
  wire head_ok = (source_head == node_p5) & ~source_empty & (state == NODE_LINKED) &
    (info_list == list_p5) & ~(is_move & late_info_p5);

  // Words in use, apart from the entry of a LINK
  wire use_info = (is_link & ~amend_p5) | is_unlink | is_drain;
  wire use_next = (is_unlink & linked_match) | (is_drain & head_ok);
  wire use_prev = is_unlink & linked_match;
  wire use_entry_other = (is_unlink & linked_match) | (is_move & head_ok) | is_tick | is_checkout;

  // A SCRUB step uses its words only while it is still the walk's next step
  // and its list is not checked out. A node step reads all three node words.
  wire scrub_node_step = is_scrub & (class_p5 != SCRUB_ENTRY);
  wire scrub_active = is_scrub & au_scrub_live & ~clear_held_p5;
  wire use_scrub_node = scrub_active & scrub_node_step;

  // The SCRUB terms are kept apart, so au_scrub_live, which comes late from
  // the audit walk, reaches only the SCRUB status and the fault flag and not
  // the done flag of the other operations and their kill.
  wire fault_other = (use_info & word_dbe_p5[NS_INFO]) | (use_next & word_dbe_p5[NS_NEXT]) |
    (use_prev & word_dbe_p5[NS_PREV]) | (use_entry_other & entry_dbe_p5);
  wire corrected_other = (use_info & word_sbe_p5[NS_INFO]) | (use_next & word_sbe_p5[NS_NEXT]) |
    (use_prev & word_sbe_p5[NS_PREV]) | (use_entry_other & entry_sbe_p5);
  wire scrub_fault = (use_scrub_node & (|word_dbe_p5)) | (scrub_active & entry_dbe_p5);
  wire scrub_corrected = (use_scrub_node & (|word_sbe_p5)) | (scrub_active & entry_sbe_p5);

  // Scrubber checks. A node must be LINKED in the walked list, and the node
  // after the walk's last node must point back at it. With no walked node
  // before it the node must be the head. An empty entry must be all zero.
  wire scrub_member = (state == NODE_LINKED) & (info_list == list_p5);
  wire scrub_back = au_walk_prev_valid ? ((prev_p5 == au_walk_prev) & ~is_head) : is_head;
  wire scrub_empty_ok = ~list_empty | ((head == {NODE_AW{1'b0}}) & (tail == {NODE_AW{1'b0}}));
  wire scrub_check = (class_p5 == SCRUB_ENTRY) ? scrub_empty_ok :
    (class_p5 == SCRUB_NODE) ? (scrub_member & scrub_back & ~list_empty) :
    (scrub_member & ~list_empty);
  wire scrub_last = (class_p5 == SCRUB_ENTRY) ? list_empty : is_tail;

  // Result code
  function [RES_W-1:0] result_code;
    input op_fault;
    input op_link_go;
    input op_popped_live;
    begin
      result_code = RES_OK;
      if (op_fault) begin
        result_code = RES_FAULT;
      end else if (is_link) begin
        if (amend_p5 & ~pair_ok) begin
          result_code = RES_SKIP;
        end else if (~op_link_go) begin
          result_code = RES_LIVE;
        end
      end else if (is_unlink) begin
        if (~linked_match & ~op_popped_live) begin
          result_code = RES_STALE;
        end
      end else if (is_drain) begin
        if (~head_ok) begin
          result_code = RES_MISMATCH;
        end
      end else if (is_scrub) begin
        if (~scrub_check) begin
          result_code = RES_MISMATCH;
        end
      end
    end
  endfunction

  // em_q_live arrives late from the emitter window, so we decide the
  // operation for both of its values and select with it last.
  wire [1:0] fault_when;
  wire [1:0] corrected_when;
  wire [1:0] done_when;
  wire [RES_W-1:0] status_when[0:1];

  genvar live;
  generate
    for (live = 0; live < 2; live = live + 1) begin : g_live
      wire link_free = (state == NODE_FREE) | ((state == NODE_POPPED) & (live == 0));
      wire link_go = amend_p5 ? pair_ok : link_free;
      wire use_link_entry = is_link & link_go;

      assign fault_when[live] = fault_other | (use_link_entry & entry_dbe_p5);
      assign corrected_when[live] = corrected_other | (use_link_entry & entry_sbe_p5);
      assign status_when[live] = result_code(fault_when[live], link_go, popped_match & (live == 1));
      assign done_when[live] = (status_when[live] == RES_OK);
    end
  endgenerate

  // A SCRUB that is no longer the walk's next step, or whose list is checked
  // out, looks at nothing.
  wire [RES_W-1:0] scrub_status = ~au_scrub_live ? RES_STALE : clear_held_p5 ? RES_SKIP :
    result_code(scrub_fault, 1'b1, 1'b0);

  wire fault = em_q_live ? fault_when[1] : fault_when[0];
  assign uncorrectable_p5 = fault | scrub_fault;
  assign corrected_p5 = (em_q_live ? corrected_when[1] : corrected_when[0]) | scrub_corrected;

  always @(*) begin
    if (is_scrub) begin
      status_p5 = scrub_status;
    end else begin
      status_p5 = em_q_live ? status_when[1] : status_when[0];
    end
  end

  wire done = em_q_live ? done_when[1] : done_when[0];
  wire do_link = done & is_link;
  wire do_unlink = done & is_unlink & linked_match;
  wire do_release = done & is_unlink & ~linked_match;
  wire do_pop = done & is_pop;
  wire do_move = done & is_move;
  wire do_append = do_link | do_move;
  wire do_scrub = is_scrub & (scrub_status == RES_OK);
  wire do_scrub_node = do_scrub & scrub_node_step;

  // Entries after the operation. A list that runs empty is stored as zero.
  wire [COUNT_W-1:0] count_up = count + {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] count_down = count - {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] source_down = source_count - {{(COUNT_W - 1) {1'b0}}, 1'b1};
  // A list that runs empty keeps its polarity, so that a walk in progress
  // still tells its visited nodes from new ones.
  wire [NODE_AW-1:0] no_node = {NODE_AW{1'b0}};
  wire [ENTRY_W-1:0] append_entry = make_entry(
      list_empty ? node_p5 : head, node_p5, count_up, polarity
  );
  wire [ENTRY_W-1:0] unlink_entry = list_last ? make_entry(
      no_node, no_node, {COUNT_W{1'b0}}, polarity
  ) : make_entry(
      is_head ? next_p5 : head, is_tail ? prev_p5 : tail, count_down, polarity
  );
  wire [ENTRY_W-1:0] drain_entry = source_last ? make_entry(
      no_node, no_node, {COUNT_W{1'b0}}, source_polarity
  ) : make_entry(
      next_p5, source_tail, source_down, source_polarity
  );

  // The walk's last step writes the walk's mark as the list's polarity.
  wire [ENTRY_W-1:0] scrub_entry = make_entry(
      head, tail, count, (scrub_node_step & is_tail) ? au_walk_mark : polarity
  );

  // Node word writes
  // A SCRUB node step writes its corrected words back.
  assign next_we_p5   = (do_append & ~list_empty) | (do_unlink & ~is_head) | is_clear | do_scrub_node;
  assign next_addr_p5 = (is_clear | is_scrub) ? node_p5 : do_unlink ? prev_p5 : tail;
  assign next_data_p5 = is_clear ? {NODE_AW{1'b0}} : (do_unlink | is_scrub) ? next_p5 : node_p5;
  assign prev_we_p5   = do_append | (do_unlink & ~is_tail) | is_clear | do_scrub_node;
  assign prev_addr_p5 = do_unlink ? next_p5 : node_p5;
  assign prev_data_p5 = is_clear ? {NODE_AW{1'b0}} : (do_unlink | is_scrub) ? prev_p5 : tail;
  assign info_we_p5   = do_append | do_pop | do_unlink | (do_release & ~pair_p5) | is_clear |
    do_scrub_node;
  assign info_addr_p5 = node_p5;

  always @(*) begin
    info_data_p5 = info_p5;
    if (is_clear) begin
      info_data_p5 = {INFO_W{1'b0}};
    end else if (is_link) begin
      info_data_p5[INFO_STATE_LSB+:STATE_W] = NODE_LINKED;
      info_data_p5[INFO_LIST_LSB+:LIST_W] = entry_list_p5;
      info_data_p5[INFO_GEN_LSB+:GEN_W] = gen_p5;
      info_data_p5[INFO_CLASS_LSB+:CLASS_W] = class_p5;
      info_data_p5[INFO_KEY_LSB+:KEY_W] = key_p5;
      info_data_p5[INFO_MARK_BIT] = polarity;
    end else if (is_move) begin
      info_data_p5[INFO_LIST_LSB+:LIST_W] = entry_list_p5;
      info_data_p5[INFO_MARK_BIT] = polarity;
    end else if (is_scrub) begin
      info_data_p5[INFO_MARK_BIT] = au_walk_mark;
    end else if (is_pop) begin
      info_data_p5[INFO_STATE_LSB+:STATE_W] = NODE_POPPED;
    end else begin
      info_data_p5[INFO_STATE_LSB+:STATE_W] = NODE_FREE;
    end
  end

  // List entry writes
  assign st_en_p5   = do_append | do_unlink | (done & (is_checkout | is_checkin)) | is_clear |
    do_scrub;
  assign st_list_p5 = entry_list_p5;
  assign st_reg_p5  = is_clear ? clear_reg_p5 : source_reg;

  always @(*) begin
    st_entry_p5 = {ENTRY_W{1'b0}};
    st_kind_p5  = ST_WR_NORMAL;
    if (is_checkout) begin
      st_entry_p5 = entry_p5;
      st_kind_p5  = ST_WR_CHECKOUT;
    end else if (is_checkin) begin
      st_entry_p5 = source_entry_p5;
      st_kind_p5  = ST_WR_CHECKIN;
    end else if (is_clear) begin
      st_kind_p5 = clear_held_p5 ? ST_WR_CHECKIN : ST_WR_NORMAL;
    end else if (is_unlink) begin
      st_entry_p5 = unlink_entry;
    end else if (is_scrub) begin
      st_entry_p5 = scrub_entry;
    end else begin
      st_entry_p5 = append_entry;
    end
  end

  // Source register write
  assign co_we_p5 = do_pop | do_move;
  assign co_reg_p5 = source_reg;
  assign co_list_p5 = list_p5;
  assign co_entry_p5 = drain_entry;

  // Result fields. The tail, state and list fields are not reported.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ENTRY_W-1:0] result_entry;
  always @(*) begin
    result_entry = {ENTRY_W{1'b0}};
    if (is_drain) begin
      result_entry = done ? drain_entry : source_entry_p5;
    end else if (is_checkin) begin
      result_entry = source_entry_p5;
    end else if (is_link | is_unlink | is_tick | is_close | is_push | is_checkout | is_scrub) begin
      result_entry = st_en_p5 ? st_entry_p5 : entry_p5;
    end
  end

  wire [INFO_W-1:0] result_info = ~node_op ? {INFO_W{1'b0}} : info_we_p5 ? info_data_p5 : info_p5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign res_list_p5 = (is_unlink | is_move) ? entry_list_p5 : list_p5;
  assign res_head_p5 = scrub_node_step ? next_p5 : result_entry[ENTRY_HEAD_LSB+:NODE_AW];
  assign res_count_p5 = result_entry[ENTRY_COUNT_LSB+:COUNT_W];
  assign res_gen_p5 = result_info[INFO_GEN_LSB+:GEN_W];
  assign res_class_p5 = result_info[INFO_CLASS_LSB+:CLASS_W];
  assign res_key_p5 = result_info[INFO_KEY_LSB+:KEY_W];

  // Scrubber result and the walk notices. An UNLINK of a LINKED node with
  // the right generation always goes ahead, so its notice does not wait for
  // the late emitter answer.
  assign res_last_p5 = scrub_last;
  assign res_mark_p5 = polarity;
  assign walk_unlink_p5 = is_unlink & linked_match & ~fault_other;
  assign walk_checkout_p5 = is_checkout & ~fault_other;
  assign walk_mark_p5 = info_p5[INFO_MARK_BIT];
  assign walk_head_p5 = is_head;
  assign walk_tail_p5 = is_tail;

  // Due queue and emitter side effects. Nothing here waits for older
  // operations, so a TICK or PUSH behind a fault still pushes. A TICK whose
  // own entry is lost pushes nothing, and the rebuild sends its orders on
  // the overdue list.
  assign due_push_p5 = is_push | (is_tick & ~fault & ~list_empty);
  assign kill_valid_p5 = do_release;

endmodule
