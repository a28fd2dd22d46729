// List operation execute stage.
// At S5 every node word and list entry of the operation is final, so we make
// the operation's decision here and build its write record for S6, its result
// and its due-queue and emitter side effects. An operation that fails its
// check or meets an uncorrectable word it needs writes nothing at all.
module mg_list_execute (
    le_valid_s5,
    le_src_s5,
    le_code_s5,
    le_node_s5,
    le_gen_s5,
    le_list_s5,
    le_class_s5,
    le_key_s5,
    le_pair_s5,
    le_amend_s5,
    le_pair_ok,
    le_next_s5,
    le_prev_s5,
    le_info_s5,
    le_word_sbe_s5,
    le_word_dbe_s5,
    le_late_info_s5,
    le_entry_list_s5,
    le_entry_s5,
    le_entry_sbe_s5,
    le_entry_dbe_s5,
    le_source_entry_s5,
    le_clear_held_s5,
    le_clear_reg_s5,
    em_q_live,
    au_scrub_live,
    au_walk_prev,
    au_walk_prev_valid,
    au_walk_mark,
    au_walk_first,
    au_walk_first_valid,
    au_walk_expect,
    le_next_we_s5,
    le_next_addr_s5,
    le_next_data_s5,
    le_prev_we_s5,
    le_prev_addr_s5,
    le_prev_data_s5,
    le_info_we_s5,
    le_info_addr_s5,
    le_info_data_s5,
    le_st_en_s5,
    le_st_list_s5,
    le_st_entry_s5,
    le_st_kind_s5,
    le_st_reg_s5,
    le_co_we_s5,
    le_co_reg_s5,
    le_co_list_s5,
    le_co_entry_s5,
    le_status_s5,
    le_res_list_s5,
    le_res_head_s5,
    le_res_count_s5,
    le_res_gen_s5,
    le_res_class_s5,
    le_res_key_s5,
    le_res_last_s5,
    le_res_mark_s5,
    le_walk_append_s5,
    le_walk_unlink_s5,
    le_walk_checkout_s5,
    le_walk_mark_s5,
    le_walk_head_s5,
    le_walk_tail_s5,
    le_due_push_s5,
    le_kill_valid_s5,
    le_corrected_s5,
    le_uncorrectable_s5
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

  input le_valid_s5;
  input [SRC_W-1:0] le_src_s5;
  input [LOP_W-1:0] le_code_s5;
  input [NODE_AW-1:0] le_node_s5;
  input [GEN_W-1:0] le_gen_s5;
  input [LIST_W-1:0] le_list_s5;
  input [CLASS_W-1:0] le_class_s5;
  input [KEY_W-1:0] le_key_s5;
  input le_pair_s5;
  input le_amend_s5;
  input le_pair_ok;
  input [NODE_AW-1:0] le_next_s5;
  input [NODE_AW-1:0] le_prev_s5;
  input [INFO_W-1:0] le_info_s5;
  input [2:0] le_word_sbe_s5;
  input [2:0] le_word_dbe_s5;
  input le_late_info_s5;
  input [LIST_W-1:0] le_entry_list_s5;
  input [ENTRY_W-1:0] le_entry_s5;
  input le_entry_sbe_s5;
  input le_entry_dbe_s5;
  input [ENTRY_W-1:0] le_source_entry_s5;
  input le_clear_held_s5;
  input le_clear_reg_s5;
  input em_q_live;
  input au_scrub_live;
  input [NODE_AW-1:0] au_walk_prev;
  input au_walk_prev_valid;
  input au_walk_mark;
  input [NODE_AW-1:0] au_walk_first;
  input au_walk_first_valid;
  input [COUNT_W-1:0] au_walk_expect;
  output le_next_we_s5;
  output [NODE_AW-1:0] le_next_addr_s5;
  output [NODE_AW-1:0] le_next_data_s5;
  output le_prev_we_s5;
  output [NODE_AW-1:0] le_prev_addr_s5;
  output [NODE_AW-1:0] le_prev_data_s5;
  output le_info_we_s5;
  output [NODE_AW-1:0] le_info_addr_s5;
  output reg [INFO_W-1:0] le_info_data_s5;
  output le_st_en_s5;
  output [LIST_W-1:0] le_st_list_s5;
  output reg [ENTRY_W-1:0] le_st_entry_s5;
  output reg [1:0] le_st_kind_s5;
  output le_st_reg_s5;
  output le_co_we_s5;
  output le_co_reg_s5;
  output [LIST_W-1:0] le_co_list_s5;
  output [ENTRY_W-1:0] le_co_entry_s5;
  output reg [RES_W-1:0] le_status_s5;
  output [LIST_W-1:0] le_res_list_s5;
  output [NODE_AW-1:0] le_res_head_s5;
  output [COUNT_W-1:0] le_res_count_s5;
  output [GEN_W-1:0] le_res_gen_s5;
  output [CLASS_W-1:0] le_res_class_s5;
  output [KEY_W-1:0] le_res_key_s5;
  output le_res_last_s5;
  output le_res_mark_s5;
  output le_walk_append_s5;
  output le_walk_unlink_s5;
  output le_walk_checkout_s5;
  output le_walk_mark_s5;
  output le_walk_head_s5;
  output le_walk_tail_s5;
  output le_due_push_s5;
  output le_kill_valid_s5;
  output le_corrected_s5;
  output le_uncorrectable_s5;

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
  wire le_is_link = le_valid_s5 & (le_code_s5 == LOP_LINK);
  wire le_is_unlink = le_valid_s5 & (le_code_s5 == LOP_UNLINK);
  wire le_is_pop = le_valid_s5 & (le_code_s5 == LOP_POP);
  wire le_is_move = le_valid_s5 & (le_code_s5 == LOP_MOVE);
  wire le_is_tick = le_valid_s5 & (le_code_s5 == LOP_TICK);
  wire le_is_close = le_valid_s5 & (le_code_s5 == LOP_CLOSE);
  wire le_is_push = le_valid_s5 & (le_code_s5 == LOP_PUSH);
  wire le_is_checkout = le_valid_s5 & (le_code_s5 == LOP_CHECKOUT);
  wire le_is_checkin = le_valid_s5 & (le_code_s5 == LOP_CHECKIN);
  wire le_is_clear = le_valid_s5 & (le_code_s5 == LOP_CLEAR);
  wire le_is_scrub = le_valid_s5 & (le_code_s5 == LOP_SCRUB);
  wire le_is_drain = le_is_pop | le_is_move;
  wire le_node_op = le_is_link | le_is_unlink | le_is_drain | le_is_clear;
  wire le_source_reg = (le_src_s5 == SRC_TE) ? (CO_CASC != 0) : (CO_EMIT != 0);

  // Node info fields
  wire [STATE_W-1:0] le_state = le_info_s5[INFO_STATE_LSB+:STATE_W];
  wire [LIST_W-1:0] le_info_list = le_info_s5[INFO_LIST_LSB+:LIST_W];
  wire [GEN_W-1:0] le_info_gen = le_info_s5[INFO_GEN_LSB+:GEN_W];

  // Entry fields
  wire [NODE_AW-1:0] le_head = le_entry_s5[ENTRY_HEAD_LSB+:NODE_AW];
  wire [NODE_AW-1:0] le_tail = le_entry_s5[ENTRY_TAIL_LSB+:NODE_AW];
  wire [COUNT_W-1:0] le_count = le_entry_s5[ENTRY_COUNT_LSB+:COUNT_W];
  wire [NODE_AW-1:0] le_source_head = le_source_entry_s5[ENTRY_HEAD_LSB+:NODE_AW];
  wire [NODE_AW-1:0] le_source_tail = le_source_entry_s5[ENTRY_TAIL_LSB+:NODE_AW];
  wire [COUNT_W-1:0] le_source_count = le_source_entry_s5[ENTRY_COUNT_LSB+:COUNT_W];
  wire le_polarity = le_entry_s5[ENTRY_POLARITY_BIT];
  wire le_source_polarity = le_source_entry_s5[ENTRY_POLARITY_BIT];
  wire le_list_empty = (le_count == {COUNT_W{1'b0}});
  wire le_list_last = (le_count == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire le_source_empty = (le_source_count == {COUNT_W{1'b0}});
  wire le_source_last = (le_source_count == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire le_is_head = (le_head == le_node_s5);
  wire le_is_tail = (le_tail == le_node_s5);

  // Node checks
  wire le_gen_match = (le_info_gen == le_gen_s5);
  wire le_linked_match = (le_state == NODE_LINKED) & le_gen_match;
  wire le_popped_match = (le_src_s5 == SRC_FE) & (le_state == NODE_POPPED) & le_gen_match;

  // A MOVE whose info word changed after S2 was steered by a stale key, so it
  // is refused and its sequencer reissues it.
  wire le_head_ok = (le_source_head == le_node_s5) & ~le_source_empty & (le_state == NODE_LINKED) &
    (le_info_list == le_list_s5) & ~(le_is_move & le_late_info_s5);

  // Words in use, apart from the entry of a LINK
  wire le_use_info = (le_is_link & ~le_amend_s5) | le_is_unlink | le_is_drain;
  wire le_use_next = (le_is_unlink & le_linked_match) | (le_is_drain & le_head_ok);
  wire le_use_prev = le_is_unlink & le_linked_match;
  wire le_use_entry_other = (le_is_unlink & le_linked_match) | (le_is_move & le_head_ok) | le_is_tick | le_is_checkout;

  // A SCRUB step uses its words only while it is still the walk's next step
  // and its list is not checked out. A node step reads all three node words.
  wire le_scrub_start_step = le_is_scrub & (le_class_s5 == SCRUB_START);
  wire le_scrub_node_step = le_is_scrub & (le_class_s5 == SCRUB_NODE);
  wire le_scrub_active = le_is_scrub & au_scrub_live & ~le_clear_held_s5;
  wire le_use_scrub_node = le_scrub_active & le_scrub_node_step;

  // The SCRUB terms are kept apart, so au_scrub_live, which comes late from
  // the audit walk, reaches only the SCRUB status and the fault flag and not
  // the done flag of the other operations and their kill.
  wire le_fault_other = (le_use_info & le_word_dbe_s5[NS_INFO]) | (le_use_next & le_word_dbe_s5[NS_NEXT]) |
    (le_use_prev & le_word_dbe_s5[NS_PREV]) | (le_use_entry_other & le_entry_dbe_s5);
  wire le_corrected_other = (le_use_info & le_word_sbe_s5[NS_INFO]) | (le_use_next & le_word_sbe_s5[NS_NEXT]) |
    (le_use_prev & le_word_sbe_s5[NS_PREV]) | (le_use_entry_other & le_entry_sbe_s5);
  wire le_scrub_fault = (le_use_scrub_node & (|le_word_dbe_s5)) | (le_scrub_active & le_entry_dbe_s5);
  wire le_scrub_corrected = (le_use_scrub_node & (|le_word_sbe_s5)) | (le_scrub_active & le_entry_sbe_s5);

  // Scrubber checks
  // A node must be LINKED in the walked list without the walk's mark, and
  // point back at the walk's last node, or be the head when there is none.
  // The walk ends at the tail or in front of the first new node, where the
  // count must match the walk's. An end step checks only the count.
  wire le_scrub_member = (le_state == NODE_LINKED) & (le_info_list == le_list_s5);
  wire le_scrub_unmarked = le_info_s5[INFO_MARK_BIT] != au_walk_mark;
  wire le_scrub_back = au_walk_prev_valid ? ((le_prev_s5 == au_walk_prev) & ~le_is_head) : le_is_head;
  wire le_scrub_empty_ok = ~le_list_empty | ((le_head == {NODE_AW{1'b0}}) & (le_tail == {NODE_AW{1'b0}}));
  wire le_scrub_before_new = au_walk_first_valid & (le_next_s5 == au_walk_first);
  wire le_scrub_node_last = le_is_tail | le_scrub_before_new;
  wire le_scrub_count_ok = le_count == au_walk_expect;
  wire le_scrub_node_ok = le_scrub_member & le_scrub_unmarked & le_scrub_back & ~le_list_empty &
    (~le_scrub_node_last | le_scrub_count_ok);
  wire le_scrub_check = (le_class_s5 == SCRUB_START) ? le_scrub_empty_ok :
    (le_class_s5 == SCRUB_NODE) ? le_scrub_node_ok : (le_scrub_empty_ok & le_scrub_count_ok);
  wire le_scrub_last = (le_class_s5 == SCRUB_START) ? le_list_empty :
    (le_class_s5 == SCRUB_NODE) ? le_scrub_node_last : 1'b1;

  // Result code
  function [RES_W-1:0] result_code;
    input op_fault;
    input op_link_go;
    input op_popped_live;
    begin
      result_code = RES_OK;
      if (op_fault) begin
        result_code = RES_FAULT;
      end else if (le_is_link) begin
        if (le_amend_s5 & ~le_pair_ok) begin
          result_code = RES_SKIP;
        end else if (~op_link_go) begin
          result_code = RES_LIVE;
        end
      end else if (le_is_unlink) begin
        if (~le_linked_match & ~op_popped_live) begin
          result_code = RES_STALE;
        end
      end else if (le_is_drain) begin
        if (~le_head_ok) begin
          result_code = RES_MISMATCH;
        end
      end else if (le_is_scrub) begin
        if (~le_scrub_check) begin
          result_code = RES_MISMATCH;
        end
      end
    end
  endfunction

  // em_q_live arrives late from the emitter window, so we decide the
  // operation for both of its values and select with it last.
  wire [1:0] le_fault_when;
  wire [1:0] le_corrected_when;
  wire [1:0] le_done_when;
  wire [RES_W-1:0] le_status_when[0:1];

  genvar live;
  generate
    for (live = 0; live < 2; live = live + 1) begin : g_live
      wire le_link_free = (le_state == NODE_FREE) | ((le_state == NODE_POPPED) & (live == 0));
      wire le_link_go = le_amend_s5 ? le_pair_ok : le_link_free;
      wire le_use_link_entry = le_is_link & le_link_go;

      assign le_fault_when[live] = le_fault_other | (le_use_link_entry & le_entry_dbe_s5);
      assign le_corrected_when[live] = le_corrected_other | (le_use_link_entry & le_entry_sbe_s5);
      assign le_status_when[live] = result_code(
          le_fault_when[live], le_link_go, le_popped_match & (live == 1)
      );
      assign le_done_when[live] = (le_status_when[live] == RES_OK);
    end
  endgenerate

  // A SCRUB that is no longer the walk's next step, or whose list is checked
  // out, looks at nothing.
  wire [RES_W-1:0] le_scrub_status = ~au_scrub_live ? RES_STALE : le_clear_held_s5 ? RES_SKIP :
    result_code(
      le_scrub_fault, 1'b1, 1'b0
  );

  wire le_fault = em_q_live ? le_fault_when[1] : le_fault_when[0];
  assign le_uncorrectable_s5 = le_fault | le_scrub_fault;
  assign le_corrected_s5 = (em_q_live ? le_corrected_when[1] : le_corrected_when[0]) | le_scrub_corrected;

  always @(*) begin
    if (le_is_scrub) begin
      le_status_s5 = le_scrub_status;
    end else begin
      le_status_s5 = em_q_live ? le_status_when[1] : le_status_when[0];
    end
  end

  wire le_done = em_q_live ? le_done_when[1] : le_done_when[0];
  wire le_do_link = le_done & le_is_link;
  wire le_do_unlink = le_done & le_is_unlink & le_linked_match;
  wire le_do_release = le_done & le_is_unlink & ~le_linked_match;
  wire le_do_pop = le_done & le_is_pop;
  wire le_do_move = le_done & le_is_move;
  wire le_do_append = le_do_link | le_do_move;
  wire le_do_scrub = le_is_scrub & (le_scrub_status == RES_OK);
  wire le_do_scrub_node = le_do_scrub & le_scrub_node_step;

  // Entries after the operation. A list that runs empty is stored as zero.
  wire [COUNT_W-1:0] le_count_up = le_count + {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] le_count_down = le_count - {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] le_source_down = le_source_count - {{(COUNT_W - 1) {1'b0}}, 1'b1};
  // A list that runs empty keeps its polarity, so that a walk in progress
  // still tells its visited nodes from new ones.
  wire [NODE_AW-1:0] le_no_node = {NODE_AW{1'b0}};
  wire [ENTRY_W-1:0] le_append_entry = make_entry(
      le_list_empty ? le_node_s5 : le_head, le_node_s5, le_count_up, le_polarity
  );
  wire [ENTRY_W-1:0] le_unlink_entry = le_list_last ? make_entry(
      le_no_node, le_no_node, {COUNT_W{1'b0}}, le_polarity
  ) : make_entry(
      le_is_head ? le_next_s5 : le_head,
      le_is_tail ? le_prev_s5 : le_tail,
      le_count_down,
      le_polarity
  );
  wire [ENTRY_W-1:0] le_drain_entry = le_source_last ? make_entry(
      le_no_node, le_no_node, {COUNT_W{1'b0}}, le_source_polarity
  ) : make_entry(
      le_next_s5, le_source_tail, le_source_down, le_source_polarity
  );

  // The start step inverts the polarity, which becomes the walk's mark.
  wire le_scrub_polarity = le_scrub_start_step ^ le_polarity;
  wire [ENTRY_W-1:0] le_scrub_entry = make_entry(le_head, le_tail, le_count, le_scrub_polarity);

  // Node word writes
  // A SCRUB node step writes its corrected words back.
  assign le_next_we_s5   = (le_do_append & ~le_list_empty) | (le_do_unlink & ~le_is_head) | le_is_clear | le_do_scrub_node;
  assign le_next_addr_s5 = (le_is_clear | le_is_scrub) ? le_node_s5 : le_do_unlink ? le_prev_s5 : le_tail;
  assign le_next_data_s5 = le_is_clear ? {NODE_AW{1'b0}} : (le_do_unlink | le_is_scrub) ? le_next_s5 : le_node_s5;
  assign le_prev_we_s5   = le_do_append | (le_do_unlink & ~le_is_tail) | le_is_clear | le_do_scrub_node;
  assign le_prev_addr_s5 = le_do_unlink ? le_next_s5 : le_node_s5;
  assign le_prev_data_s5 = le_is_clear ? {NODE_AW{1'b0}} : (le_do_unlink | le_is_scrub) ? le_prev_s5 : le_tail;
  assign le_info_we_s5   = le_do_append | le_do_pop | le_do_unlink | (le_do_release & ~le_pair_s5) | le_is_clear |
    le_do_scrub_node;
  assign le_info_addr_s5 = le_node_s5;

  always @(*) begin
    le_info_data_s5 = le_info_s5;
    if (le_is_clear) begin
      le_info_data_s5 = {INFO_W{1'b0}};
    end else if (le_is_link) begin
      le_info_data_s5[INFO_STATE_LSB+:STATE_W] = NODE_LINKED;
      le_info_data_s5[INFO_LIST_LSB+:LIST_W] = le_entry_list_s5;
      le_info_data_s5[INFO_GEN_LSB+:GEN_W] = le_gen_s5;
      le_info_data_s5[INFO_CLASS_LSB+:CLASS_W] = le_class_s5;
      le_info_data_s5[INFO_KEY_LSB+:KEY_W] = le_key_s5;
      le_info_data_s5[INFO_MARK_BIT] = le_polarity;
    end else if (le_is_move) begin
      le_info_data_s5[INFO_LIST_LSB+:LIST_W] = le_entry_list_s5;
      le_info_data_s5[INFO_MARK_BIT] = le_polarity;
    end else if (le_is_scrub) begin
      le_info_data_s5[INFO_MARK_BIT] = au_walk_mark;
    end else if (le_is_pop) begin
      le_info_data_s5[INFO_STATE_LSB+:STATE_W] = NODE_POPPED;
    end else begin
      le_info_data_s5[INFO_STATE_LSB+:STATE_W] = NODE_FREE;
    end
  end

  // List entry writes
  assign le_st_en_s5   = le_do_append | le_do_unlink | (le_done & (le_is_checkout | le_is_checkin)) | le_is_clear |
    le_do_scrub;
  assign le_st_list_s5 = le_entry_list_s5;
  assign le_st_reg_s5 = le_is_clear ? le_clear_reg_s5 : le_source_reg;

  always @(*) begin
    le_st_entry_s5 = {ENTRY_W{1'b0}};
    le_st_kind_s5  = ST_WR_NORMAL;
    if (le_is_checkout) begin
      le_st_entry_s5 = le_entry_s5;
      le_st_kind_s5  = ST_WR_CHECKOUT;
    end else if (le_is_checkin) begin
      le_st_entry_s5 = le_source_entry_s5;
      le_st_kind_s5  = ST_WR_CHECKIN;
    end else if (le_is_clear) begin
      le_st_kind_s5 = le_clear_held_s5 ? ST_WR_CHECKIN : ST_WR_NORMAL;
    end else if (le_is_unlink) begin
      le_st_entry_s5 = le_unlink_entry;
    end else if (le_is_scrub) begin
      le_st_entry_s5 = le_scrub_entry;
    end else begin
      le_st_entry_s5 = le_append_entry;
    end
  end

  // Source register write
  assign le_co_we_s5 = le_do_pop | le_do_move;
  assign le_co_reg_s5 = le_source_reg;
  assign le_co_list_s5 = le_list_s5;
  assign le_co_entry_s5 = le_drain_entry;

  // Result fields. The tail, state and list fields are not reported.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ENTRY_W-1:0] le_result_entry;
  always @(*) begin
    le_result_entry = {ENTRY_W{1'b0}};
    if (le_is_drain) begin
      le_result_entry = le_done ? le_drain_entry : le_source_entry_s5;
    end else if (le_is_checkin) begin
      le_result_entry = le_source_entry_s5;
    end else if (le_is_link | le_is_unlink | le_is_tick | le_is_close | le_is_push | le_is_checkout | le_is_scrub) begin
      le_result_entry = le_st_en_s5 ? le_st_entry_s5 : le_entry_s5;
    end
  end

  wire [INFO_W-1:0] le_result_info = ~le_node_op ? {INFO_W{1'b0}} : le_info_we_s5 ? le_info_data_s5 : le_info_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign le_res_list_s5 = (le_is_unlink | le_is_move) ? le_entry_list_s5 : le_list_s5;
  assign le_res_head_s5 = le_scrub_node_step ? le_next_s5 : le_result_entry[ENTRY_HEAD_LSB+:NODE_AW];
  assign le_res_count_s5 = le_result_entry[ENTRY_COUNT_LSB+:COUNT_W];
  assign le_res_gen_s5 = le_result_info[INFO_GEN_LSB+:GEN_W];
  assign le_res_class_s5 = le_result_info[INFO_CLASS_LSB+:CLASS_W];
  assign le_res_key_s5 = le_result_info[INFO_KEY_LSB+:KEY_W];

  // Scrubber result and the walk notices. An UNLINK of a LINKED node with
  // the right generation always goes ahead, so its notice does not wait for
  // the late emitter answer. An append notice goes to a register in the
  // audit unit, so it may wait for that answer.
  assign le_res_last_s5 = le_scrub_last;
  assign le_res_mark_s5 = le_scrub_polarity;
  assign le_walk_append_s5 = le_do_append;
  assign le_walk_unlink_s5 = le_is_unlink & le_linked_match & ~le_fault_other;
  assign le_walk_checkout_s5 = le_is_checkout & ~le_fault_other;
  assign le_walk_mark_s5 = le_info_s5[INFO_MARK_BIT];
  assign le_walk_head_s5 = le_is_head;
  assign le_walk_tail_s5 = le_is_tail;

  // Due queue and emitter side effects. Nothing here waits for older
  // operations, so a TICK or PUSH behind a fault still pushes. A TICK whose
  // own entry is lost pushes nothing, and the rebuild sends its orders on
  // the overdue list.
  assign le_due_push_s5 = le_is_push | (le_is_tick & ~le_fault & ~le_list_empty);
  assign le_kill_valid_s5 = le_do_release;

endmodule
