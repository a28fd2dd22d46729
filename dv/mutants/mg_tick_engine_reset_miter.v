// Written by dv/mutants/miter.py for te_op_chain_q --when 'te_op_chain=gold_te_op_valid' --register-when 'rst_n && gold_te_op_valid_q'

module mg_tick_engine_miter (
    input clk,
    input rst_n,
    input [63:0] time_ns,
    input rg_enable,
    input au_init_done,
    input au_hold,
    input le_te_grant,
    input le_res_valid,
    input [1:0] le_res_src,
    input [3:0] le_res_code,
    input [2:0] le_res_status,
    input [15:0] le_res_head,
    input [16:0] le_res_count,
    input st_fns_valid,
    input st_fns_found,
    input [7:0] st_fns_index,
    input [99:0] st_co_entry,
    input em_l0_pending,
    input em_l0_room,
    input le_iss_valid,
    input [1:0] le_iss_src,
    input [3:0] le_iss_code,
    input [8:0] le_iss_list,
    input [25:0] le_iss_key,
    input [1:0] le_iss_class,
    input [71:0] ss_bucket_list
);

  wire [44:0] gold_te_now_tick;
  wire [63:0] gold_te_edge_ns;
  wire gold_te_time_locked;
  wire [44:0] gold_te_cur;
  wire [36:0] gold_te_f0;
  wire [30:0] gold_te_f1;
  wire [24:0] gold_te_f2;
  wire gold_te_catching_up;
  wire gold_te_op_valid;
  wire [3:0] gold_te_op_code;
  wire [15:0] gold_te_op_node;
  wire [8:0] gold_te_op_list;
  wire gold_te_op_chain;
  wire gold_te_op_first;
  wire gold_te_op_chk;
  wire [8:0] gold_te_op_chk_lo;
  wire [8:0] gold_te_op_chk_hi;
  wire gold_te_st_fns_req;
  wire [1:0] gold_te_st_fns_level;
  wire [7:0] gold_te_st_fns_start;
  wire gold_u_time_track_te_time_locked;
  wire [63:0] gold_u_time_track_time_s0;
  wire [63:0] gold_u_time_track_edge_ns;
  wire [44:0] gold_u_time_track_now_tick;
  wire gold_u_time_track_valid_s1;
  wire gold_u_time_track_down_s1;
  wire [63:0] gold_u_time_track_mag_s1;
  wire [71:0] gold_u_time_track_edge_plain_s1;
  wire [71:0] gold_u_time_track_edge_carry_s1;
  wire [44:0] gold_u_time_track_tick_up_s1;
  wire gold_u_time_track_valid_s2;
  wire gold_u_time_track_down_s2;
  wire [68:0] gold_u_time_track_high_gt_s2;
  wire [68:0] gold_u_time_track_high_eq_s2;
  wire [68:0] gold_u_time_track_low_ge_s2;
  wire gold_u_time_track_valid_s3;
  wire gold_u_time_track_down_s3;
  wire [63:0] gold_u_time_track_step_ns_s3;
  wire [44:0] gold_u_time_track_step_tick_s3;
  wire gold_te_started;
  wire gold_te_live;
  wire [44:0] gold_te_cur_q;
  wire [44:0] gold_te_cur_next;
  wire [36:0] gold_te_page_plus;
  wire [36:0] gold_te_f0_q;
  wire [30:0] gold_te_f1_q;
  wire [24:0] gold_te_f2_q;
  wire [36:0] gold_te_f0_plus;
  wire [30:0] gold_te_f1_plus;
  wire [24:0] gold_te_f2_plus;
  wire gold_te_lt_q;
  wire gold_te_same_page_q;
  wire [7:0] gold_te_now_slot_q;
  wire gold_te_need0_q;
  wire gold_te_need1_q;
  wire gold_te_need2_q;
  wire gold_te_lower_q;
  wire [2:0] gold_te_settle;
  wire gold_te_l0_pending_q;
  wire gold_te_l0_room_q;
  wire gold_te_res_valid_q;
  wire [1:0] gold_te_res_src_q;
  wire [3:0] gold_te_res_code_q;
  wire [2:0] gold_te_res_status_q;
  wire [15:0] gold_te_res_head_q;
  wire [16:0] gold_te_res_count_q;
  wire gold_te_hold_q;
  wire gold_te_fault_seen;
  wire [3:0] gold_te_drain;
  wire gold_te_op_valid_q;
  wire [3:0] gold_te_op_code_q;
  wire [15:0] gold_te_op_node_q;
  wire [8:0] gold_te_op_list_q;
  wire gold_te_op_chain_q;
  wire gold_te_op_first_q;
  wire gold_te_op_chk_q;
  wire [8:0] gold_te_op_chk_lo_q;
  wire [8:0] gold_te_op_chk_hi_q;
  wire gold_te_op_tick;
  wire gold_te_op_push;
  wire [2:0] gold_te_op_done;
  wire gold_te_granted_q;
  wire gold_te_granted_tick_q;
  wire gold_te_granted_push_q;
  wire [1:0] gold_te_tick_state;
  wire [3:0] gold_te_tick_age;
  wire [44:0] gold_te_tick_target;
  wire [44:0] gold_te_tick_target_next;
  wire gold_te_tick_end;
  wire gold_te_tick_lt_after;
  wire gold_te_tick_push;
  wire gold_te_limit_q;
  wire [7:0] gold_te_limit_slot_q;
  wire [7:0] gold_te_limit_plus_q;
  wire gold_te_limit_last_q;
  wire gold_te_limit_start_q;
  wire gold_te_limit_below_q;
  wire gold_te_limit_same_q;
  wire [7:0] gold_te_limit_now_q;
  wire gold_te_start_last_q;
  wire gold_te_scan_found_q;
  wire [7:0] gold_te_scan_index_q;
  wire [7:0] gold_te_scan_plus_q;
  wire [7:0] gold_te_scan_minus_q;
  wire gold_te_scan_within_q;
  wire gold_te_scan_last_q;
  wire gold_te_scan_start_q;
  wire gold_te_scan_below_q;
  wire gold_te_fns_req_q;
  wire [1:0] gold_te_fns_level_q;
  wire [7:0] gold_te_fns_start_q;
  wire gold_te_fns_tick;
  wire [1:0] gold_te_fns_tick_tag;
  wire [1:0] gold_te_fns_casc_tag;
  wire [2:0] gold_u_cascade_state;
  wire [1:0] gold_u_cascade_level;
  wire [8:0] gold_u_cascade_src;
  wire [7:0] gold_u_cascade_slot;
  wire [3:0] gold_u_cascade_age;
  wire gold_u_cascade_pending;
  wire gold_u_cascade_checkout_wait;
  wire [2:0] gold_u_cascade_moves_out;
  wire [16:0] gold_u_cascade_uncovered;
  wire gold_u_cascade_resync;
  wire gold_u_cascade_chain_ok;
  wire [15:0] gold_u_cascade_next_head;
  wire [15:0] gold_u_cascade_last_head;
  wire [16:0] gold_u_cascade_last_count;
  wire [1:0] gold_u_cascade_checkin_wait;
  wire gold_u_cascade_held_occupied;
  wire gold_u_close_queue_iss_valid_q;
  wire [1:0] gold_u_close_queue_iss_src_q;
  wire [3:0] gold_u_close_queue_iss_code_q;
  wire [2:0] gold_u_close_queue_iss_bucket_q;
  wire [25:0] gold_u_close_queue_iss_key_q;
  wire [1:0] gold_u_close_queue_iss_class_q;
  wire [4:0] gold_u_close_queue_head;
  wire [4:0] gold_u_close_queue_tail;
  wire [5:0] gold_u_close_queue_count;
  wire gold_u_close_queue_head_valid_q;
  wire gold_u_close_queue_head_late_q;
  wire [26:0] gold_u_close_queue_head_tick_q;
  wire [8:0] gold_u_close_queue_head_list_q;
  wire gold_u_close_queue_due_q;
  wire gold_u_close_queue_clip_q;
  wire [7:0] gold_u_close_queue_slot_q;
  wire [1:0] gold_u_close_queue_settle;
  wire [36:0] gold_u_close_queue_entries_0_;
  wire [36:0] gold_u_close_queue_entries_1_;
  wire [36:0] gold_u_close_queue_entries_2_;
  wire [36:0] gold_u_close_queue_entries_3_;
  wire [36:0] gold_u_close_queue_entries_4_;
  wire [36:0] gold_u_close_queue_entries_5_;
  wire [36:0] gold_u_close_queue_entries_6_;
  wire [36:0] gold_u_close_queue_entries_7_;
  wire [36:0] gold_u_close_queue_entries_8_;
  wire [36:0] gold_u_close_queue_entries_9_;
  wire [36:0] gold_u_close_queue_entries_10_;
  wire [36:0] gold_u_close_queue_entries_11_;
  wire [36:0] gold_u_close_queue_entries_12_;
  wire [36:0] gold_u_close_queue_entries_13_;
  wire [36:0] gold_u_close_queue_entries_14_;
  wire [36:0] gold_u_close_queue_entries_15_;
  wire [36:0] gold_u_close_queue_entries_16_;
  wire [36:0] gold_u_close_queue_entries_17_;
  wire [36:0] gold_u_close_queue_entries_18_;
  wire [36:0] gold_u_close_queue_entries_19_;
  wire [36:0] gold_u_close_queue_entries_20_;
  wire [36:0] gold_u_close_queue_entries_21_;
  wire [36:0] gold_u_close_queue_entries_22_;
  wire [36:0] gold_u_close_queue_entries_23_;
  wire [36:0] gold_u_close_queue_entries_24_;
  wire [36:0] gold_u_close_queue_entries_25_;
  wire [36:0] gold_u_close_queue_entries_26_;
  wire [36:0] gold_u_close_queue_entries_27_;
  wire [36:0] gold_u_close_queue_entries_28_;
  wire [36:0] gold_u_close_queue_entries_29_;
  wire [36:0] gold_u_close_queue_entries_30_;
  wire [36:0] gold_u_close_queue_entries_31_;

  wire [44:0] gate_te_now_tick;
  wire [63:0] gate_te_edge_ns;
  wire gate_te_time_locked;
  wire [44:0] gate_te_cur;
  wire [36:0] gate_te_f0;
  wire [30:0] gate_te_f1;
  wire [24:0] gate_te_f2;
  wire gate_te_catching_up;
  wire gate_te_op_valid;
  wire [3:0] gate_te_op_code;
  wire [15:0] gate_te_op_node;
  wire [8:0] gate_te_op_list;
  wire gate_te_op_chain;
  wire gate_te_op_first;
  wire gate_te_op_chk;
  wire [8:0] gate_te_op_chk_lo;
  wire [8:0] gate_te_op_chk_hi;
  wire gate_te_st_fns_req;
  wire [1:0] gate_te_st_fns_level;
  wire [7:0] gate_te_st_fns_start;
  wire gate_u_time_track_te_time_locked;
  wire [63:0] gate_u_time_track_time_s0;
  wire [63:0] gate_u_time_track_edge_ns;
  wire [44:0] gate_u_time_track_now_tick;
  wire gate_u_time_track_valid_s1;
  wire gate_u_time_track_down_s1;
  wire [63:0] gate_u_time_track_mag_s1;
  wire [71:0] gate_u_time_track_edge_plain_s1;
  wire [71:0] gate_u_time_track_edge_carry_s1;
  wire [44:0] gate_u_time_track_tick_up_s1;
  wire gate_u_time_track_valid_s2;
  wire gate_u_time_track_down_s2;
  wire [68:0] gate_u_time_track_high_gt_s2;
  wire [68:0] gate_u_time_track_high_eq_s2;
  wire [68:0] gate_u_time_track_low_ge_s2;
  wire gate_u_time_track_valid_s3;
  wire gate_u_time_track_down_s3;
  wire [63:0] gate_u_time_track_step_ns_s3;
  wire [44:0] gate_u_time_track_step_tick_s3;
  wire gate_te_started;
  wire gate_te_live;
  wire [44:0] gate_te_cur_q;
  wire [44:0] gate_te_cur_next;
  wire [36:0] gate_te_page_plus;
  wire [36:0] gate_te_f0_q;
  wire [30:0] gate_te_f1_q;
  wire [24:0] gate_te_f2_q;
  wire [36:0] gate_te_f0_plus;
  wire [30:0] gate_te_f1_plus;
  wire [24:0] gate_te_f2_plus;
  wire gate_te_lt_q;
  wire gate_te_same_page_q;
  wire [7:0] gate_te_now_slot_q;
  wire gate_te_need0_q;
  wire gate_te_need1_q;
  wire gate_te_need2_q;
  wire gate_te_lower_q;
  wire [2:0] gate_te_settle;
  wire gate_te_l0_pending_q;
  wire gate_te_l0_room_q;
  wire gate_te_res_valid_q;
  wire [1:0] gate_te_res_src_q;
  wire [3:0] gate_te_res_code_q;
  wire [2:0] gate_te_res_status_q;
  wire [15:0] gate_te_res_head_q;
  wire [16:0] gate_te_res_count_q;
  wire gate_te_hold_q;
  wire gate_te_fault_seen;
  wire [3:0] gate_te_drain;
  wire gate_te_op_valid_q;
  wire [3:0] gate_te_op_code_q;
  wire [15:0] gate_te_op_node_q;
  wire [8:0] gate_te_op_list_q;
  wire gate_te_op_chain_q;
  wire gate_te_op_first_q;
  wire gate_te_op_chk_q;
  wire [8:0] gate_te_op_chk_lo_q;
  wire [8:0] gate_te_op_chk_hi_q;
  wire gate_te_op_tick;
  wire gate_te_op_push;
  wire [2:0] gate_te_op_done;
  wire gate_te_granted_q;
  wire gate_te_granted_tick_q;
  wire gate_te_granted_push_q;
  wire [1:0] gate_te_tick_state;
  wire [3:0] gate_te_tick_age;
  wire [44:0] gate_te_tick_target;
  wire [44:0] gate_te_tick_target_next;
  wire gate_te_tick_end;
  wire gate_te_tick_lt_after;
  wire gate_te_tick_push;
  wire gate_te_limit_q;
  wire [7:0] gate_te_limit_slot_q;
  wire [7:0] gate_te_limit_plus_q;
  wire gate_te_limit_last_q;
  wire gate_te_limit_start_q;
  wire gate_te_limit_below_q;
  wire gate_te_limit_same_q;
  wire [7:0] gate_te_limit_now_q;
  wire gate_te_start_last_q;
  wire gate_te_scan_found_q;
  wire [7:0] gate_te_scan_index_q;
  wire [7:0] gate_te_scan_plus_q;
  wire [7:0] gate_te_scan_minus_q;
  wire gate_te_scan_within_q;
  wire gate_te_scan_last_q;
  wire gate_te_scan_start_q;
  wire gate_te_scan_below_q;
  wire gate_te_fns_req_q;
  wire [1:0] gate_te_fns_level_q;
  wire [7:0] gate_te_fns_start_q;
  wire gate_te_fns_tick;
  wire [1:0] gate_te_fns_tick_tag;
  wire [1:0] gate_te_fns_casc_tag;
  wire [2:0] gate_u_cascade_state;
  wire [1:0] gate_u_cascade_level;
  wire [8:0] gate_u_cascade_src;
  wire [7:0] gate_u_cascade_slot;
  wire [3:0] gate_u_cascade_age;
  wire gate_u_cascade_pending;
  wire gate_u_cascade_checkout_wait;
  wire [2:0] gate_u_cascade_moves_out;
  wire [16:0] gate_u_cascade_uncovered;
  wire gate_u_cascade_resync;
  wire gate_u_cascade_chain_ok;
  wire [15:0] gate_u_cascade_next_head;
  wire [15:0] gate_u_cascade_last_head;
  wire [16:0] gate_u_cascade_last_count;
  wire [1:0] gate_u_cascade_checkin_wait;
  wire gate_u_cascade_held_occupied;
  wire gate_u_close_queue_iss_valid_q;
  wire [1:0] gate_u_close_queue_iss_src_q;
  wire [3:0] gate_u_close_queue_iss_code_q;
  wire [2:0] gate_u_close_queue_iss_bucket_q;
  wire [25:0] gate_u_close_queue_iss_key_q;
  wire [1:0] gate_u_close_queue_iss_class_q;
  wire [4:0] gate_u_close_queue_head;
  wire [4:0] gate_u_close_queue_tail;
  wire [5:0] gate_u_close_queue_count;
  wire gate_u_close_queue_head_valid_q;
  wire gate_u_close_queue_head_late_q;
  wire [26:0] gate_u_close_queue_head_tick_q;
  wire [8:0] gate_u_close_queue_head_list_q;
  wire gate_u_close_queue_due_q;
  wire gate_u_close_queue_clip_q;
  wire [7:0] gate_u_close_queue_slot_q;
  wire [1:0] gate_u_close_queue_settle;
  wire [36:0] gate_u_close_queue_entries_0_;
  wire [36:0] gate_u_close_queue_entries_1_;
  wire [36:0] gate_u_close_queue_entries_2_;
  wire [36:0] gate_u_close_queue_entries_3_;
  wire [36:0] gate_u_close_queue_entries_4_;
  wire [36:0] gate_u_close_queue_entries_5_;
  wire [36:0] gate_u_close_queue_entries_6_;
  wire [36:0] gate_u_close_queue_entries_7_;
  wire [36:0] gate_u_close_queue_entries_8_;
  wire [36:0] gate_u_close_queue_entries_9_;
  wire [36:0] gate_u_close_queue_entries_10_;
  wire [36:0] gate_u_close_queue_entries_11_;
  wire [36:0] gate_u_close_queue_entries_12_;
  wire [36:0] gate_u_close_queue_entries_13_;
  wire [36:0] gate_u_close_queue_entries_14_;
  wire [36:0] gate_u_close_queue_entries_15_;
  wire [36:0] gate_u_close_queue_entries_16_;
  wire [36:0] gate_u_close_queue_entries_17_;
  wire [36:0] gate_u_close_queue_entries_18_;
  wire [36:0] gate_u_close_queue_entries_19_;
  wire [36:0] gate_u_close_queue_entries_20_;
  wire [36:0] gate_u_close_queue_entries_21_;
  wire [36:0] gate_u_close_queue_entries_22_;
  wire [36:0] gate_u_close_queue_entries_23_;
  wire [36:0] gate_u_close_queue_entries_24_;
  wire [36:0] gate_u_close_queue_entries_25_;
  wire [36:0] gate_u_close_queue_entries_26_;
  wire [36:0] gate_u_close_queue_entries_27_;
  wire [36:0] gate_u_close_queue_entries_28_;
  wire [36:0] gate_u_close_queue_entries_29_;
  wire [36:0] gate_u_close_queue_entries_30_;
  wire [36:0] gate_u_close_queue_entries_31_;

  mg_tick_engine_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .rg_enable(rg_enable),
      .au_init_done(au_init_done),
      .au_hold(au_hold),
      .le_te_grant(le_te_grant),
      .le_res_valid(le_res_valid),
      .le_res_src(le_res_src),
      .le_res_code(le_res_code),
      .le_res_status(le_res_status),
      .le_res_head(le_res_head),
      .le_res_count(le_res_count),
      .st_fns_valid(st_fns_valid),
      .st_fns_found(st_fns_found),
      .st_fns_index(st_fns_index),
      .st_co_entry(st_co_entry),
      .em_l0_pending(em_l0_pending),
      .em_l0_room(em_l0_room),
      .le_iss_valid(le_iss_valid),
      .le_iss_src(le_iss_src),
      .le_iss_code(le_iss_code),
      .le_iss_list(le_iss_list),
      .le_iss_key(le_iss_key),
      .le_iss_class(le_iss_class),
      .ss_bucket_list(ss_bucket_list),
      .te_now_tick(gold_te_now_tick),
      .te_edge_ns(gold_te_edge_ns),
      .te_time_locked(gold_te_time_locked),
      .te_cur(gold_te_cur),
      .te_f0(gold_te_f0),
      .te_f1(gold_te_f1),
      .te_f2(gold_te_f2),
      .te_catching_up(gold_te_catching_up),
      .te_op_valid(gold_te_op_valid),
      .te_op_code(gold_te_op_code),
      .te_op_node(gold_te_op_node),
      .te_op_list(gold_te_op_list),
      .te_op_chain(gold_te_op_chain),
      .te_op_first(gold_te_op_first),
      .te_op_chk(gold_te_op_chk),
      .te_op_chk_lo(gold_te_op_chk_lo),
      .te_op_chk_hi(gold_te_op_chk_hi),
      .te_st_fns_req(gold_te_st_fns_req),
      .te_st_fns_level(gold_te_st_fns_level),
      .te_st_fns_start(gold_te_st_fns_start),
      .\u_time_track.te_time_locked (gold_u_time_track_te_time_locked),
      .\u_time_track.time_s0 (gold_u_time_track_time_s0),
      .\u_time_track.edge_ns (gold_u_time_track_edge_ns),
      .\u_time_track.now_tick (gold_u_time_track_now_tick),
      .\u_time_track.valid_s1 (gold_u_time_track_valid_s1),
      .\u_time_track.down_s1 (gold_u_time_track_down_s1),
      .\u_time_track.mag_s1 (gold_u_time_track_mag_s1),
      .\u_time_track.edge_plain_s1 (gold_u_time_track_edge_plain_s1),
      .\u_time_track.edge_carry_s1 (gold_u_time_track_edge_carry_s1),
      .\u_time_track.tick_up_s1 (gold_u_time_track_tick_up_s1),
      .\u_time_track.valid_s2 (gold_u_time_track_valid_s2),
      .\u_time_track.down_s2 (gold_u_time_track_down_s2),
      .\u_time_track.high_gt_s2 (gold_u_time_track_high_gt_s2),
      .\u_time_track.high_eq_s2 (gold_u_time_track_high_eq_s2),
      .\u_time_track.low_ge_s2 (gold_u_time_track_low_ge_s2),
      .\u_time_track.valid_s3 (gold_u_time_track_valid_s3),
      .\u_time_track.down_s3 (gold_u_time_track_down_s3),
      .\u_time_track.step_ns_s3 (gold_u_time_track_step_ns_s3),
      .\u_time_track.step_tick_s3 (gold_u_time_track_step_tick_s3),
      .te_started(gold_te_started),
      .te_live(gold_te_live),
      .te_cur_q(gold_te_cur_q),
      .te_cur_next(gold_te_cur_next),
      .te_page_plus(gold_te_page_plus),
      .te_f0_q(gold_te_f0_q),
      .te_f1_q(gold_te_f1_q),
      .te_f2_q(gold_te_f2_q),
      .te_f0_plus(gold_te_f0_plus),
      .te_f1_plus(gold_te_f1_plus),
      .te_f2_plus(gold_te_f2_plus),
      .te_lt_q(gold_te_lt_q),
      .te_same_page_q(gold_te_same_page_q),
      .te_now_slot_q(gold_te_now_slot_q),
      .te_need0_q(gold_te_need0_q),
      .te_need1_q(gold_te_need1_q),
      .te_need2_q(gold_te_need2_q),
      .te_lower_q(gold_te_lower_q),
      .te_settle(gold_te_settle),
      .te_l0_pending_q(gold_te_l0_pending_q),
      .te_l0_room_q(gold_te_l0_room_q),
      .te_res_valid_q(gold_te_res_valid_q),
      .te_res_src_q(gold_te_res_src_q),
      .te_res_code_q(gold_te_res_code_q),
      .te_res_status_q(gold_te_res_status_q),
      .te_res_head_q(gold_te_res_head_q),
      .te_res_count_q(gold_te_res_count_q),
      .te_hold_q(gold_te_hold_q),
      .te_fault_seen(gold_te_fault_seen),
      .te_drain(gold_te_drain),
      .te_op_valid_q(gold_te_op_valid_q),
      .te_op_code_q(gold_te_op_code_q),
      .te_op_node_q(gold_te_op_node_q),
      .te_op_list_q(gold_te_op_list_q),
      .te_op_chain_q(gold_te_op_chain_q),
      .te_op_first_q(gold_te_op_first_q),
      .te_op_chk_q(gold_te_op_chk_q),
      .te_op_chk_lo_q(gold_te_op_chk_lo_q),
      .te_op_chk_hi_q(gold_te_op_chk_hi_q),
      .te_op_tick(gold_te_op_tick),
      .te_op_push(gold_te_op_push),
      .te_op_done(gold_te_op_done),
      .te_granted_q(gold_te_granted_q),
      .te_granted_tick_q(gold_te_granted_tick_q),
      .te_granted_push_q(gold_te_granted_push_q),
      .te_tick_state(gold_te_tick_state),
      .te_tick_age(gold_te_tick_age),
      .te_tick_target(gold_te_tick_target),
      .te_tick_target_next(gold_te_tick_target_next),
      .te_tick_end(gold_te_tick_end),
      .te_tick_lt_after(gold_te_tick_lt_after),
      .te_tick_push(gold_te_tick_push),
      .te_limit_q(gold_te_limit_q),
      .te_limit_slot_q(gold_te_limit_slot_q),
      .te_limit_plus_q(gold_te_limit_plus_q),
      .te_limit_last_q(gold_te_limit_last_q),
      .te_limit_start_q(gold_te_limit_start_q),
      .te_limit_below_q(gold_te_limit_below_q),
      .te_limit_same_q(gold_te_limit_same_q),
      .te_limit_now_q(gold_te_limit_now_q),
      .te_start_last_q(gold_te_start_last_q),
      .te_scan_found_q(gold_te_scan_found_q),
      .te_scan_index_q(gold_te_scan_index_q),
      .te_scan_plus_q(gold_te_scan_plus_q),
      .te_scan_minus_q(gold_te_scan_minus_q),
      .te_scan_within_q(gold_te_scan_within_q),
      .te_scan_last_q(gold_te_scan_last_q),
      .te_scan_start_q(gold_te_scan_start_q),
      .te_scan_below_q(gold_te_scan_below_q),
      .te_fns_req_q(gold_te_fns_req_q),
      .te_fns_level_q(gold_te_fns_level_q),
      .te_fns_start_q(gold_te_fns_start_q),
      .te_fns_tick(gold_te_fns_tick),
      .te_fns_tick_tag(gold_te_fns_tick_tag),
      .te_fns_casc_tag(gold_te_fns_casc_tag),
      .\u_cascade.state (gold_u_cascade_state),
      .\u_cascade.level (gold_u_cascade_level),
      .\u_cascade.src (gold_u_cascade_src),
      .\u_cascade.slot (gold_u_cascade_slot),
      .\u_cascade.age (gold_u_cascade_age),
      .\u_cascade.pending (gold_u_cascade_pending),
      .\u_cascade.checkout_wait (gold_u_cascade_checkout_wait),
      .\u_cascade.moves_out (gold_u_cascade_moves_out),
      .\u_cascade.uncovered (gold_u_cascade_uncovered),
      .\u_cascade.resync (gold_u_cascade_resync),
      .\u_cascade.chain_ok (gold_u_cascade_chain_ok),
      .\u_cascade.next_head (gold_u_cascade_next_head),
      .\u_cascade.last_head (gold_u_cascade_last_head),
      .\u_cascade.last_count (gold_u_cascade_last_count),
      .\u_cascade.checkin_wait (gold_u_cascade_checkin_wait),
      .\u_cascade.held_occupied (gold_u_cascade_held_occupied),
      .\u_close_queue.iss_valid_q (gold_u_close_queue_iss_valid_q),
      .\u_close_queue.iss_src_q (gold_u_close_queue_iss_src_q),
      .\u_close_queue.iss_code_q (gold_u_close_queue_iss_code_q),
      .\u_close_queue.iss_bucket_q (gold_u_close_queue_iss_bucket_q),
      .\u_close_queue.iss_key_q (gold_u_close_queue_iss_key_q),
      .\u_close_queue.iss_class_q (gold_u_close_queue_iss_class_q),
      .\u_close_queue.head (gold_u_close_queue_head),
      .\u_close_queue.tail (gold_u_close_queue_tail),
      .\u_close_queue.count (gold_u_close_queue_count),
      .\u_close_queue.head_valid_q (gold_u_close_queue_head_valid_q),
      .\u_close_queue.head_late_q (gold_u_close_queue_head_late_q),
      .\u_close_queue.head_tick_q (gold_u_close_queue_head_tick_q),
      .\u_close_queue.head_list_q (gold_u_close_queue_head_list_q),
      .\u_close_queue.due_q (gold_u_close_queue_due_q),
      .\u_close_queue.clip_q (gold_u_close_queue_clip_q),
      .\u_close_queue.slot_q (gold_u_close_queue_slot_q),
      .\u_close_queue.settle (gold_u_close_queue_settle),
      .\u_close_queue.entries[0] (gold_u_close_queue_entries_0_),
      .\u_close_queue.entries[1] (gold_u_close_queue_entries_1_),
      .\u_close_queue.entries[2] (gold_u_close_queue_entries_2_),
      .\u_close_queue.entries[3] (gold_u_close_queue_entries_3_),
      .\u_close_queue.entries[4] (gold_u_close_queue_entries_4_),
      .\u_close_queue.entries[5] (gold_u_close_queue_entries_5_),
      .\u_close_queue.entries[6] (gold_u_close_queue_entries_6_),
      .\u_close_queue.entries[7] (gold_u_close_queue_entries_7_),
      .\u_close_queue.entries[8] (gold_u_close_queue_entries_8_),
      .\u_close_queue.entries[9] (gold_u_close_queue_entries_9_),
      .\u_close_queue.entries[10] (gold_u_close_queue_entries_10_),
      .\u_close_queue.entries[11] (gold_u_close_queue_entries_11_),
      .\u_close_queue.entries[12] (gold_u_close_queue_entries_12_),
      .\u_close_queue.entries[13] (gold_u_close_queue_entries_13_),
      .\u_close_queue.entries[14] (gold_u_close_queue_entries_14_),
      .\u_close_queue.entries[15] (gold_u_close_queue_entries_15_),
      .\u_close_queue.entries[16] (gold_u_close_queue_entries_16_),
      .\u_close_queue.entries[17] (gold_u_close_queue_entries_17_),
      .\u_close_queue.entries[18] (gold_u_close_queue_entries_18_),
      .\u_close_queue.entries[19] (gold_u_close_queue_entries_19_),
      .\u_close_queue.entries[20] (gold_u_close_queue_entries_20_),
      .\u_close_queue.entries[21] (gold_u_close_queue_entries_21_),
      .\u_close_queue.entries[22] (gold_u_close_queue_entries_22_),
      .\u_close_queue.entries[23] (gold_u_close_queue_entries_23_),
      .\u_close_queue.entries[24] (gold_u_close_queue_entries_24_),
      .\u_close_queue.entries[25] (gold_u_close_queue_entries_25_),
      .\u_close_queue.entries[26] (gold_u_close_queue_entries_26_),
      .\u_close_queue.entries[27] (gold_u_close_queue_entries_27_),
      .\u_close_queue.entries[28] (gold_u_close_queue_entries_28_),
      .\u_close_queue.entries[29] (gold_u_close_queue_entries_29_),
      .\u_close_queue.entries[30] (gold_u_close_queue_entries_30_),
      .\u_close_queue.entries[31] (gold_u_close_queue_entries_31_)
  );

  mg_tick_engine_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .rg_enable(rg_enable),
      .au_init_done(au_init_done),
      .au_hold(au_hold),
      .le_te_grant(le_te_grant),
      .le_res_valid(le_res_valid),
      .le_res_src(le_res_src),
      .le_res_code(le_res_code),
      .le_res_status(le_res_status),
      .le_res_head(le_res_head),
      .le_res_count(le_res_count),
      .st_fns_valid(st_fns_valid),
      .st_fns_found(st_fns_found),
      .st_fns_index(st_fns_index),
      .st_co_entry(st_co_entry),
      .em_l0_pending(em_l0_pending),
      .em_l0_room(em_l0_room),
      .le_iss_valid(le_iss_valid),
      .le_iss_src(le_iss_src),
      .le_iss_code(le_iss_code),
      .le_iss_list(le_iss_list),
      .le_iss_key(le_iss_key),
      .le_iss_class(le_iss_class),
      .ss_bucket_list(ss_bucket_list),
      .te_now_tick(gate_te_now_tick),
      .te_edge_ns(gate_te_edge_ns),
      .te_time_locked(gate_te_time_locked),
      .te_cur(gate_te_cur),
      .te_f0(gate_te_f0),
      .te_f1(gate_te_f1),
      .te_f2(gate_te_f2),
      .te_catching_up(gate_te_catching_up),
      .te_op_valid(gate_te_op_valid),
      .te_op_code(gate_te_op_code),
      .te_op_node(gate_te_op_node),
      .te_op_list(gate_te_op_list),
      .te_op_chain(gate_te_op_chain),
      .te_op_first(gate_te_op_first),
      .te_op_chk(gate_te_op_chk),
      .te_op_chk_lo(gate_te_op_chk_lo),
      .te_op_chk_hi(gate_te_op_chk_hi),
      .te_st_fns_req(gate_te_st_fns_req),
      .te_st_fns_level(gate_te_st_fns_level),
      .te_st_fns_start(gate_te_st_fns_start),
      .\u_time_track.te_time_locked (gate_u_time_track_te_time_locked),
      .\u_time_track.time_s0 (gate_u_time_track_time_s0),
      .\u_time_track.edge_ns (gate_u_time_track_edge_ns),
      .\u_time_track.now_tick (gate_u_time_track_now_tick),
      .\u_time_track.valid_s1 (gate_u_time_track_valid_s1),
      .\u_time_track.down_s1 (gate_u_time_track_down_s1),
      .\u_time_track.mag_s1 (gate_u_time_track_mag_s1),
      .\u_time_track.edge_plain_s1 (gate_u_time_track_edge_plain_s1),
      .\u_time_track.edge_carry_s1 (gate_u_time_track_edge_carry_s1),
      .\u_time_track.tick_up_s1 (gate_u_time_track_tick_up_s1),
      .\u_time_track.valid_s2 (gate_u_time_track_valid_s2),
      .\u_time_track.down_s2 (gate_u_time_track_down_s2),
      .\u_time_track.high_gt_s2 (gate_u_time_track_high_gt_s2),
      .\u_time_track.high_eq_s2 (gate_u_time_track_high_eq_s2),
      .\u_time_track.low_ge_s2 (gate_u_time_track_low_ge_s2),
      .\u_time_track.valid_s3 (gate_u_time_track_valid_s3),
      .\u_time_track.down_s3 (gate_u_time_track_down_s3),
      .\u_time_track.step_ns_s3 (gate_u_time_track_step_ns_s3),
      .\u_time_track.step_tick_s3 (gate_u_time_track_step_tick_s3),
      .te_started(gate_te_started),
      .te_live(gate_te_live),
      .te_cur_q(gate_te_cur_q),
      .te_cur_next(gate_te_cur_next),
      .te_page_plus(gate_te_page_plus),
      .te_f0_q(gate_te_f0_q),
      .te_f1_q(gate_te_f1_q),
      .te_f2_q(gate_te_f2_q),
      .te_f0_plus(gate_te_f0_plus),
      .te_f1_plus(gate_te_f1_plus),
      .te_f2_plus(gate_te_f2_plus),
      .te_lt_q(gate_te_lt_q),
      .te_same_page_q(gate_te_same_page_q),
      .te_now_slot_q(gate_te_now_slot_q),
      .te_need0_q(gate_te_need0_q),
      .te_need1_q(gate_te_need1_q),
      .te_need2_q(gate_te_need2_q),
      .te_lower_q(gate_te_lower_q),
      .te_settle(gate_te_settle),
      .te_l0_pending_q(gate_te_l0_pending_q),
      .te_l0_room_q(gate_te_l0_room_q),
      .te_res_valid_q(gate_te_res_valid_q),
      .te_res_src_q(gate_te_res_src_q),
      .te_res_code_q(gate_te_res_code_q),
      .te_res_status_q(gate_te_res_status_q),
      .te_res_head_q(gate_te_res_head_q),
      .te_res_count_q(gate_te_res_count_q),
      .te_hold_q(gate_te_hold_q),
      .te_fault_seen(gate_te_fault_seen),
      .te_drain(gate_te_drain),
      .te_op_valid_q(gate_te_op_valid_q),
      .te_op_code_q(gate_te_op_code_q),
      .te_op_node_q(gate_te_op_node_q),
      .te_op_list_q(gate_te_op_list_q),
      .te_op_chain_q(gate_te_op_chain_q),
      .te_op_first_q(gate_te_op_first_q),
      .te_op_chk_q(gate_te_op_chk_q),
      .te_op_chk_lo_q(gate_te_op_chk_lo_q),
      .te_op_chk_hi_q(gate_te_op_chk_hi_q),
      .te_op_tick(gate_te_op_tick),
      .te_op_push(gate_te_op_push),
      .te_op_done(gate_te_op_done),
      .te_granted_q(gate_te_granted_q),
      .te_granted_tick_q(gate_te_granted_tick_q),
      .te_granted_push_q(gate_te_granted_push_q),
      .te_tick_state(gate_te_tick_state),
      .te_tick_age(gate_te_tick_age),
      .te_tick_target(gate_te_tick_target),
      .te_tick_target_next(gate_te_tick_target_next),
      .te_tick_end(gate_te_tick_end),
      .te_tick_lt_after(gate_te_tick_lt_after),
      .te_tick_push(gate_te_tick_push),
      .te_limit_q(gate_te_limit_q),
      .te_limit_slot_q(gate_te_limit_slot_q),
      .te_limit_plus_q(gate_te_limit_plus_q),
      .te_limit_last_q(gate_te_limit_last_q),
      .te_limit_start_q(gate_te_limit_start_q),
      .te_limit_below_q(gate_te_limit_below_q),
      .te_limit_same_q(gate_te_limit_same_q),
      .te_limit_now_q(gate_te_limit_now_q),
      .te_start_last_q(gate_te_start_last_q),
      .te_scan_found_q(gate_te_scan_found_q),
      .te_scan_index_q(gate_te_scan_index_q),
      .te_scan_plus_q(gate_te_scan_plus_q),
      .te_scan_minus_q(gate_te_scan_minus_q),
      .te_scan_within_q(gate_te_scan_within_q),
      .te_scan_last_q(gate_te_scan_last_q),
      .te_scan_start_q(gate_te_scan_start_q),
      .te_scan_below_q(gate_te_scan_below_q),
      .te_fns_req_q(gate_te_fns_req_q),
      .te_fns_level_q(gate_te_fns_level_q),
      .te_fns_start_q(gate_te_fns_start_q),
      .te_fns_tick(gate_te_fns_tick),
      .te_fns_tick_tag(gate_te_fns_tick_tag),
      .te_fns_casc_tag(gate_te_fns_casc_tag),
      .\u_cascade.state (gate_u_cascade_state),
      .\u_cascade.level (gate_u_cascade_level),
      .\u_cascade.src (gate_u_cascade_src),
      .\u_cascade.slot (gate_u_cascade_slot),
      .\u_cascade.age (gate_u_cascade_age),
      .\u_cascade.pending (gate_u_cascade_pending),
      .\u_cascade.checkout_wait (gate_u_cascade_checkout_wait),
      .\u_cascade.moves_out (gate_u_cascade_moves_out),
      .\u_cascade.uncovered (gate_u_cascade_uncovered),
      .\u_cascade.resync (gate_u_cascade_resync),
      .\u_cascade.chain_ok (gate_u_cascade_chain_ok),
      .\u_cascade.next_head (gate_u_cascade_next_head),
      .\u_cascade.last_head (gate_u_cascade_last_head),
      .\u_cascade.last_count (gate_u_cascade_last_count),
      .\u_cascade.checkin_wait (gate_u_cascade_checkin_wait),
      .\u_cascade.held_occupied (gate_u_cascade_held_occupied),
      .\u_close_queue.iss_valid_q (gate_u_close_queue_iss_valid_q),
      .\u_close_queue.iss_src_q (gate_u_close_queue_iss_src_q),
      .\u_close_queue.iss_code_q (gate_u_close_queue_iss_code_q),
      .\u_close_queue.iss_bucket_q (gate_u_close_queue_iss_bucket_q),
      .\u_close_queue.iss_key_q (gate_u_close_queue_iss_key_q),
      .\u_close_queue.iss_class_q (gate_u_close_queue_iss_class_q),
      .\u_close_queue.head (gate_u_close_queue_head),
      .\u_close_queue.tail (gate_u_close_queue_tail),
      .\u_close_queue.count (gate_u_close_queue_count),
      .\u_close_queue.head_valid_q (gate_u_close_queue_head_valid_q),
      .\u_close_queue.head_late_q (gate_u_close_queue_head_late_q),
      .\u_close_queue.head_tick_q (gate_u_close_queue_head_tick_q),
      .\u_close_queue.head_list_q (gate_u_close_queue_head_list_q),
      .\u_close_queue.due_q (gate_u_close_queue_due_q),
      .\u_close_queue.clip_q (gate_u_close_queue_clip_q),
      .\u_close_queue.slot_q (gate_u_close_queue_slot_q),
      .\u_close_queue.settle (gate_u_close_queue_settle),
      .\u_close_queue.entries[0] (gate_u_close_queue_entries_0_),
      .\u_close_queue.entries[1] (gate_u_close_queue_entries_1_),
      .\u_close_queue.entries[2] (gate_u_close_queue_entries_2_),
      .\u_close_queue.entries[3] (gate_u_close_queue_entries_3_),
      .\u_close_queue.entries[4] (gate_u_close_queue_entries_4_),
      .\u_close_queue.entries[5] (gate_u_close_queue_entries_5_),
      .\u_close_queue.entries[6] (gate_u_close_queue_entries_6_),
      .\u_close_queue.entries[7] (gate_u_close_queue_entries_7_),
      .\u_close_queue.entries[8] (gate_u_close_queue_entries_8_),
      .\u_close_queue.entries[9] (gate_u_close_queue_entries_9_),
      .\u_close_queue.entries[10] (gate_u_close_queue_entries_10_),
      .\u_close_queue.entries[11] (gate_u_close_queue_entries_11_),
      .\u_close_queue.entries[12] (gate_u_close_queue_entries_12_),
      .\u_close_queue.entries[13] (gate_u_close_queue_entries_13_),
      .\u_close_queue.entries[14] (gate_u_close_queue_entries_14_),
      .\u_close_queue.entries[15] (gate_u_close_queue_entries_15_),
      .\u_close_queue.entries[16] (gate_u_close_queue_entries_16_),
      .\u_close_queue.entries[17] (gate_u_close_queue_entries_17_),
      .\u_close_queue.entries[18] (gate_u_close_queue_entries_18_),
      .\u_close_queue.entries[19] (gate_u_close_queue_entries_19_),
      .\u_close_queue.entries[20] (gate_u_close_queue_entries_20_),
      .\u_close_queue.entries[21] (gate_u_close_queue_entries_21_),
      .\u_close_queue.entries[22] (gate_u_close_queue_entries_22_),
      .\u_close_queue.entries[23] (gate_u_close_queue_entries_23_),
      .\u_close_queue.entries[24] (gate_u_close_queue_entries_24_),
      .\u_close_queue.entries[25] (gate_u_close_queue_entries_25_),
      .\u_close_queue.entries[26] (gate_u_close_queue_entries_26_),
      .\u_close_queue.entries[27] (gate_u_close_queue_entries_27_),
      .\u_close_queue.entries[28] (gate_u_close_queue_entries_28_),
      .\u_close_queue.entries[29] (gate_u_close_queue_entries_29_),
      .\u_close_queue.entries[30] (gate_u_close_queue_entries_30_),
      .\u_close_queue.entries[31] (gate_u_close_queue_entries_31_)
  );

  reg init = 1'b1;
  reg after_reset = 1'b1;
  always @(posedge clk) begin
    init <= 1'b0;
    after_reset <= !rst_n;
  end

  always @* begin
    if (init) assume (!rst_n);

    // registers without a reset power up the same in both copies
    if (init) begin
      assume (gold_u_time_track_te_time_locked == gate_u_time_track_te_time_locked);
      assume (gold_u_time_track_time_s0 == gate_u_time_track_time_s0);
      assume (gold_u_time_track_edge_ns == gate_u_time_track_edge_ns);
      assume (gold_u_time_track_now_tick == gate_u_time_track_now_tick);
      assume (gold_u_time_track_valid_s1 == gate_u_time_track_valid_s1);
      assume (gold_u_time_track_down_s1 == gate_u_time_track_down_s1);
      assume (gold_u_time_track_mag_s1 == gate_u_time_track_mag_s1);
      assume (gold_u_time_track_edge_plain_s1 == gate_u_time_track_edge_plain_s1);
      assume (gold_u_time_track_edge_carry_s1 == gate_u_time_track_edge_carry_s1);
      assume (gold_u_time_track_tick_up_s1 == gate_u_time_track_tick_up_s1);
      assume (gold_u_time_track_valid_s2 == gate_u_time_track_valid_s2);
      assume (gold_u_time_track_down_s2 == gate_u_time_track_down_s2);
      assume (gold_u_time_track_high_gt_s2 == gate_u_time_track_high_gt_s2);
      assume (gold_u_time_track_high_eq_s2 == gate_u_time_track_high_eq_s2);
      assume (gold_u_time_track_low_ge_s2 == gate_u_time_track_low_ge_s2);
      assume (gold_u_time_track_valid_s3 == gate_u_time_track_valid_s3);
      assume (gold_u_time_track_down_s3 == gate_u_time_track_down_s3);
      assume (gold_u_time_track_step_ns_s3 == gate_u_time_track_step_ns_s3);
      assume (gold_u_time_track_step_tick_s3 == gate_u_time_track_step_tick_s3);
      assume (gold_te_started == gate_te_started);
      assume (gold_te_live == gate_te_live);
      assume (gold_te_cur_q == gate_te_cur_q);
      assume (gold_te_cur_next == gate_te_cur_next);
      assume (gold_te_page_plus == gate_te_page_plus);
      assume (gold_te_f0_q == gate_te_f0_q);
      assume (gold_te_f1_q == gate_te_f1_q);
      assume (gold_te_f2_q == gate_te_f2_q);
      assume (gold_te_f0_plus == gate_te_f0_plus);
      assume (gold_te_f1_plus == gate_te_f1_plus);
      assume (gold_te_f2_plus == gate_te_f2_plus);
      assume (gold_te_lt_q == gate_te_lt_q);
      assume (gold_te_same_page_q == gate_te_same_page_q);
      assume (gold_te_now_slot_q == gate_te_now_slot_q);
      assume (gold_te_need0_q == gate_te_need0_q);
      assume (gold_te_need1_q == gate_te_need1_q);
      assume (gold_te_need2_q == gate_te_need2_q);
      assume (gold_te_lower_q == gate_te_lower_q);
      assume (gold_te_settle == gate_te_settle);
      assume (gold_te_l0_pending_q == gate_te_l0_pending_q);
      assume (gold_te_l0_room_q == gate_te_l0_room_q);
      assume (gold_te_res_valid_q == gate_te_res_valid_q);
      assume (gold_te_res_src_q == gate_te_res_src_q);
      assume (gold_te_res_code_q == gate_te_res_code_q);
      assume (gold_te_res_status_q == gate_te_res_status_q);
      assume (gold_te_res_head_q == gate_te_res_head_q);
      assume (gold_te_res_count_q == gate_te_res_count_q);
      assume (gold_te_hold_q == gate_te_hold_q);
      assume (gold_te_fault_seen == gate_te_fault_seen);
      assume (gold_te_drain == gate_te_drain);
      assume (gold_te_op_valid_q == gate_te_op_valid_q);
      assume (gold_te_op_code_q == gate_te_op_code_q);
      assume (gold_te_op_node_q == gate_te_op_node_q);
      assume (gold_te_op_list_q == gate_te_op_list_q);
      assume (gold_te_op_first_q == gate_te_op_first_q);
      assume (gold_te_op_chk_q == gate_te_op_chk_q);
      assume (gold_te_op_chk_lo_q == gate_te_op_chk_lo_q);
      assume (gold_te_op_chk_hi_q == gate_te_op_chk_hi_q);
      assume (gold_te_op_tick == gate_te_op_tick);
      assume (gold_te_op_push == gate_te_op_push);
      assume (gold_te_op_done == gate_te_op_done);
      assume (gold_te_granted_q == gate_te_granted_q);
      assume (gold_te_granted_tick_q == gate_te_granted_tick_q);
      assume (gold_te_granted_push_q == gate_te_granted_push_q);
      assume (gold_te_tick_state == gate_te_tick_state);
      assume (gold_te_tick_age == gate_te_tick_age);
      assume (gold_te_tick_target == gate_te_tick_target);
      assume (gold_te_tick_target_next == gate_te_tick_target_next);
      assume (gold_te_tick_end == gate_te_tick_end);
      assume (gold_te_tick_lt_after == gate_te_tick_lt_after);
      assume (gold_te_tick_push == gate_te_tick_push);
      assume (gold_te_limit_q == gate_te_limit_q);
      assume (gold_te_limit_slot_q == gate_te_limit_slot_q);
      assume (gold_te_limit_plus_q == gate_te_limit_plus_q);
      assume (gold_te_limit_last_q == gate_te_limit_last_q);
      assume (gold_te_limit_start_q == gate_te_limit_start_q);
      assume (gold_te_limit_below_q == gate_te_limit_below_q);
      assume (gold_te_limit_same_q == gate_te_limit_same_q);
      assume (gold_te_limit_now_q == gate_te_limit_now_q);
      assume (gold_te_start_last_q == gate_te_start_last_q);
      assume (gold_te_scan_found_q == gate_te_scan_found_q);
      assume (gold_te_scan_index_q == gate_te_scan_index_q);
      assume (gold_te_scan_plus_q == gate_te_scan_plus_q);
      assume (gold_te_scan_minus_q == gate_te_scan_minus_q);
      assume (gold_te_scan_within_q == gate_te_scan_within_q);
      assume (gold_te_scan_last_q == gate_te_scan_last_q);
      assume (gold_te_scan_start_q == gate_te_scan_start_q);
      assume (gold_te_scan_below_q == gate_te_scan_below_q);
      assume (gold_te_fns_req_q == gate_te_fns_req_q);
      assume (gold_te_fns_level_q == gate_te_fns_level_q);
      assume (gold_te_fns_start_q == gate_te_fns_start_q);
      assume (gold_te_fns_tick == gate_te_fns_tick);
      assume (gold_te_fns_tick_tag == gate_te_fns_tick_tag);
      assume (gold_te_fns_casc_tag == gate_te_fns_casc_tag);
      assume (gold_u_cascade_state == gate_u_cascade_state);
      assume (gold_u_cascade_level == gate_u_cascade_level);
      assume (gold_u_cascade_src == gate_u_cascade_src);
      assume (gold_u_cascade_slot == gate_u_cascade_slot);
      assume (gold_u_cascade_age == gate_u_cascade_age);
      assume (gold_u_cascade_pending == gate_u_cascade_pending);
      assume (gold_u_cascade_checkout_wait == gate_u_cascade_checkout_wait);
      assume (gold_u_cascade_moves_out == gate_u_cascade_moves_out);
      assume (gold_u_cascade_uncovered == gate_u_cascade_uncovered);
      assume (gold_u_cascade_resync == gate_u_cascade_resync);
      assume (gold_u_cascade_chain_ok == gate_u_cascade_chain_ok);
      assume (gold_u_cascade_next_head == gate_u_cascade_next_head);
      assume (gold_u_cascade_last_head == gate_u_cascade_last_head);
      assume (gold_u_cascade_last_count == gate_u_cascade_last_count);
      assume (gold_u_cascade_checkin_wait == gate_u_cascade_checkin_wait);
      assume (gold_u_cascade_held_occupied == gate_u_cascade_held_occupied);
      assume (gold_u_close_queue_iss_valid_q == gate_u_close_queue_iss_valid_q);
      assume (gold_u_close_queue_iss_src_q == gate_u_close_queue_iss_src_q);
      assume (gold_u_close_queue_iss_code_q == gate_u_close_queue_iss_code_q);
      assume (gold_u_close_queue_iss_bucket_q == gate_u_close_queue_iss_bucket_q);
      assume (gold_u_close_queue_iss_key_q == gate_u_close_queue_iss_key_q);
      assume (gold_u_close_queue_iss_class_q == gate_u_close_queue_iss_class_q);
      assume (gold_u_close_queue_head == gate_u_close_queue_head);
      assume (gold_u_close_queue_tail == gate_u_close_queue_tail);
      assume (gold_u_close_queue_count == gate_u_close_queue_count);
      assume (gold_u_close_queue_head_valid_q == gate_u_close_queue_head_valid_q);
      assume (gold_u_close_queue_head_late_q == gate_u_close_queue_head_late_q);
      assume (gold_u_close_queue_head_tick_q == gate_u_close_queue_head_tick_q);
      assume (gold_u_close_queue_head_list_q == gate_u_close_queue_head_list_q);
      assume (gold_u_close_queue_due_q == gate_u_close_queue_due_q);
      assume (gold_u_close_queue_clip_q == gate_u_close_queue_clip_q);
      assume (gold_u_close_queue_slot_q == gate_u_close_queue_slot_q);
      assume (gold_u_close_queue_settle == gate_u_close_queue_settle);
      assume (gold_u_close_queue_entries_0_ == gate_u_close_queue_entries_0_);
      assume (gold_u_close_queue_entries_1_ == gate_u_close_queue_entries_1_);
      assume (gold_u_close_queue_entries_2_ == gate_u_close_queue_entries_2_);
      assume (gold_u_close_queue_entries_3_ == gate_u_close_queue_entries_3_);
      assume (gold_u_close_queue_entries_4_ == gate_u_close_queue_entries_4_);
      assume (gold_u_close_queue_entries_5_ == gate_u_close_queue_entries_5_);
      assume (gold_u_close_queue_entries_6_ == gate_u_close_queue_entries_6_);
      assume (gold_u_close_queue_entries_7_ == gate_u_close_queue_entries_7_);
      assume (gold_u_close_queue_entries_8_ == gate_u_close_queue_entries_8_);
      assume (gold_u_close_queue_entries_9_ == gate_u_close_queue_entries_9_);
      assume (gold_u_close_queue_entries_10_ == gate_u_close_queue_entries_10_);
      assume (gold_u_close_queue_entries_11_ == gate_u_close_queue_entries_11_);
      assume (gold_u_close_queue_entries_12_ == gate_u_close_queue_entries_12_);
      assume (gold_u_close_queue_entries_13_ == gate_u_close_queue_entries_13_);
      assume (gold_u_close_queue_entries_14_ == gate_u_close_queue_entries_14_);
      assume (gold_u_close_queue_entries_15_ == gate_u_close_queue_entries_15_);
      assume (gold_u_close_queue_entries_16_ == gate_u_close_queue_entries_16_);
      assume (gold_u_close_queue_entries_17_ == gate_u_close_queue_entries_17_);
      assume (gold_u_close_queue_entries_18_ == gate_u_close_queue_entries_18_);
      assume (gold_u_close_queue_entries_19_ == gate_u_close_queue_entries_19_);
      assume (gold_u_close_queue_entries_20_ == gate_u_close_queue_entries_20_);
      assume (gold_u_close_queue_entries_21_ == gate_u_close_queue_entries_21_);
      assume (gold_u_close_queue_entries_22_ == gate_u_close_queue_entries_22_);
      assume (gold_u_close_queue_entries_23_ == gate_u_close_queue_entries_23_);
      assume (gold_u_close_queue_entries_24_ == gate_u_close_queue_entries_24_);
      assume (gold_u_close_queue_entries_25_ == gate_u_close_queue_entries_25_);
      assume (gold_u_close_queue_entries_26_ == gate_u_close_queue_entries_26_);
      assume (gold_u_close_queue_entries_27_ == gate_u_close_queue_entries_27_);
      assume (gold_u_close_queue_entries_28_ == gate_u_close_queue_entries_28_);
      assume (gold_u_close_queue_entries_29_ == gate_u_close_queue_entries_29_);
      assume (gold_u_close_queue_entries_30_ == gate_u_close_queue_entries_30_);
      assume (gold_u_close_queue_entries_31_ == gate_u_close_queue_entries_31_);
    end

    if (!init) begin
      assert (gold_te_now_tick == gate_te_now_tick);
      assert (gold_te_edge_ns == gate_te_edge_ns);
      assert (gold_te_time_locked == gate_te_time_locked);
      assert (gold_te_cur == gate_te_cur);
      assert (gold_te_f0 == gate_te_f0);
      assert (gold_te_f1 == gate_te_f1);
      assert (gold_te_f2 == gate_te_f2);
      assert (gold_te_catching_up == gate_te_catching_up);
      assert (gold_te_op_valid == gate_te_op_valid);
      assert (gold_te_op_code == gate_te_op_code);
      assert (gold_te_op_node == gate_te_op_node);
      assert (gold_te_op_list == gate_te_op_list);
      if (gold_te_op_valid) assert (gold_te_op_chain == gate_te_op_chain);
      assert (gold_te_op_first == gate_te_op_first);
      assert (gold_te_op_chk == gate_te_op_chk);
      assert (gold_te_op_chk_lo == gate_te_op_chk_lo);
      assert (gold_te_op_chk_hi == gate_te_op_chk_hi);
      assert (gold_te_st_fns_req == gate_te_st_fns_req);
      assert (gold_te_st_fns_level == gate_te_st_fns_level);
      assert (gold_te_st_fns_start == gate_te_st_fns_start);
      assert (gold_u_time_track_te_time_locked == gate_u_time_track_te_time_locked);
      assert (gold_u_time_track_time_s0 == gate_u_time_track_time_s0);
      assert (gold_u_time_track_edge_ns == gate_u_time_track_edge_ns);
      assert (gold_u_time_track_now_tick == gate_u_time_track_now_tick);
      assert (gold_u_time_track_valid_s1 == gate_u_time_track_valid_s1);
      assert (gold_u_time_track_down_s1 == gate_u_time_track_down_s1);
      assert (gold_u_time_track_mag_s1 == gate_u_time_track_mag_s1);
      assert (gold_u_time_track_edge_plain_s1 == gate_u_time_track_edge_plain_s1);
      assert (gold_u_time_track_edge_carry_s1 == gate_u_time_track_edge_carry_s1);
      assert (gold_u_time_track_tick_up_s1 == gate_u_time_track_tick_up_s1);
      assert (gold_u_time_track_valid_s2 == gate_u_time_track_valid_s2);
      assert (gold_u_time_track_down_s2 == gate_u_time_track_down_s2);
      assert (gold_u_time_track_high_gt_s2 == gate_u_time_track_high_gt_s2);
      assert (gold_u_time_track_high_eq_s2 == gate_u_time_track_high_eq_s2);
      assert (gold_u_time_track_low_ge_s2 == gate_u_time_track_low_ge_s2);
      assert (gold_u_time_track_valid_s3 == gate_u_time_track_valid_s3);
      assert (gold_u_time_track_down_s3 == gate_u_time_track_down_s3);
      assert (gold_u_time_track_step_ns_s3 == gate_u_time_track_step_ns_s3);
      assert (gold_u_time_track_step_tick_s3 == gate_u_time_track_step_tick_s3);
      assert (gold_te_started == gate_te_started);
      assert (gold_te_live == gate_te_live);
      assert (gold_te_cur_q == gate_te_cur_q);
      assert (gold_te_cur_next == gate_te_cur_next);
      assert (gold_te_page_plus == gate_te_page_plus);
      assert (gold_te_f0_q == gate_te_f0_q);
      assert (gold_te_f1_q == gate_te_f1_q);
      assert (gold_te_f2_q == gate_te_f2_q);
      assert (gold_te_f0_plus == gate_te_f0_plus);
      assert (gold_te_f1_plus == gate_te_f1_plus);
      assert (gold_te_f2_plus == gate_te_f2_plus);
      assert (gold_te_lt_q == gate_te_lt_q);
      assert (gold_te_same_page_q == gate_te_same_page_q);
      assert (gold_te_now_slot_q == gate_te_now_slot_q);
      assert (gold_te_need0_q == gate_te_need0_q);
      assert (gold_te_need1_q == gate_te_need1_q);
      assert (gold_te_need2_q == gate_te_need2_q);
      assert (gold_te_lower_q == gate_te_lower_q);
      assert (gold_te_settle == gate_te_settle);
      assert (gold_te_l0_pending_q == gate_te_l0_pending_q);
      assert (gold_te_l0_room_q == gate_te_l0_room_q);
      assert (gold_te_res_valid_q == gate_te_res_valid_q);
      assert (gold_te_res_src_q == gate_te_res_src_q);
      assert (gold_te_res_code_q == gate_te_res_code_q);
      assert (gold_te_res_status_q == gate_te_res_status_q);
      assert (gold_te_res_head_q == gate_te_res_head_q);
      assert (gold_te_res_count_q == gate_te_res_count_q);
      assert (gold_te_hold_q == gate_te_hold_q);
      assert (gold_te_fault_seen == gate_te_fault_seen);
      assert (gold_te_drain == gate_te_drain);
      assert (gold_te_op_valid_q == gate_te_op_valid_q);
      assert (gold_te_op_code_q == gate_te_op_code_q);
      assert (gold_te_op_node_q == gate_te_op_node_q);
      assert (gold_te_op_list_q == gate_te_op_list_q);
      if (rst_n && gold_te_op_valid_q) assert (gold_te_op_chain_q == gate_te_op_chain_q);
      assert (gold_te_op_first_q == gate_te_op_first_q);
      assert (gold_te_op_chk_q == gate_te_op_chk_q);
      assert (gold_te_op_chk_lo_q == gate_te_op_chk_lo_q);
      assert (gold_te_op_chk_hi_q == gate_te_op_chk_hi_q);
      assert (gold_te_op_tick == gate_te_op_tick);
      assert (gold_te_op_push == gate_te_op_push);
      assert (gold_te_op_done == gate_te_op_done);
      assert (gold_te_granted_q == gate_te_granted_q);
      assert (gold_te_granted_tick_q == gate_te_granted_tick_q);
      assert (gold_te_granted_push_q == gate_te_granted_push_q);
      assert (gold_te_tick_state == gate_te_tick_state);
      assert (gold_te_tick_age == gate_te_tick_age);
      assert (gold_te_tick_target == gate_te_tick_target);
      assert (gold_te_tick_target_next == gate_te_tick_target_next);
      assert (gold_te_tick_end == gate_te_tick_end);
      assert (gold_te_tick_lt_after == gate_te_tick_lt_after);
      assert (gold_te_tick_push == gate_te_tick_push);
      assert (gold_te_limit_q == gate_te_limit_q);
      assert (gold_te_limit_slot_q == gate_te_limit_slot_q);
      assert (gold_te_limit_plus_q == gate_te_limit_plus_q);
      assert (gold_te_limit_last_q == gate_te_limit_last_q);
      assert (gold_te_limit_start_q == gate_te_limit_start_q);
      assert (gold_te_limit_below_q == gate_te_limit_below_q);
      assert (gold_te_limit_same_q == gate_te_limit_same_q);
      assert (gold_te_limit_now_q == gate_te_limit_now_q);
      assert (gold_te_start_last_q == gate_te_start_last_q);
      assert (gold_te_scan_found_q == gate_te_scan_found_q);
      assert (gold_te_scan_index_q == gate_te_scan_index_q);
      assert (gold_te_scan_plus_q == gate_te_scan_plus_q);
      assert (gold_te_scan_minus_q == gate_te_scan_minus_q);
      assert (gold_te_scan_within_q == gate_te_scan_within_q);
      assert (gold_te_scan_last_q == gate_te_scan_last_q);
      assert (gold_te_scan_start_q == gate_te_scan_start_q);
      assert (gold_te_scan_below_q == gate_te_scan_below_q);
      assert (gold_te_fns_req_q == gate_te_fns_req_q);
      assert (gold_te_fns_level_q == gate_te_fns_level_q);
      assert (gold_te_fns_start_q == gate_te_fns_start_q);
      assert (gold_te_fns_tick == gate_te_fns_tick);
      assert (gold_te_fns_tick_tag == gate_te_fns_tick_tag);
      assert (gold_te_fns_casc_tag == gate_te_fns_casc_tag);
      assert (gold_u_cascade_state == gate_u_cascade_state);
      assert (gold_u_cascade_level == gate_u_cascade_level);
      assert (gold_u_cascade_src == gate_u_cascade_src);
      assert (gold_u_cascade_slot == gate_u_cascade_slot);
      assert (gold_u_cascade_age == gate_u_cascade_age);
      assert (gold_u_cascade_pending == gate_u_cascade_pending);
      assert (gold_u_cascade_checkout_wait == gate_u_cascade_checkout_wait);
      assert (gold_u_cascade_moves_out == gate_u_cascade_moves_out);
      assert (gold_u_cascade_uncovered == gate_u_cascade_uncovered);
      assert (gold_u_cascade_resync == gate_u_cascade_resync);
      assert (gold_u_cascade_chain_ok == gate_u_cascade_chain_ok);
      assert (gold_u_cascade_next_head == gate_u_cascade_next_head);
      assert (gold_u_cascade_last_head == gate_u_cascade_last_head);
      assert (gold_u_cascade_last_count == gate_u_cascade_last_count);
      assert (gold_u_cascade_checkin_wait == gate_u_cascade_checkin_wait);
      assert (gold_u_cascade_held_occupied == gate_u_cascade_held_occupied);
      assert (gold_u_close_queue_iss_valid_q == gate_u_close_queue_iss_valid_q);
      assert (gold_u_close_queue_iss_src_q == gate_u_close_queue_iss_src_q);
      assert (gold_u_close_queue_iss_code_q == gate_u_close_queue_iss_code_q);
      assert (gold_u_close_queue_iss_bucket_q == gate_u_close_queue_iss_bucket_q);
      assert (gold_u_close_queue_iss_key_q == gate_u_close_queue_iss_key_q);
      assert (gold_u_close_queue_iss_class_q == gate_u_close_queue_iss_class_q);
      assert (gold_u_close_queue_head == gate_u_close_queue_head);
      assert (gold_u_close_queue_tail == gate_u_close_queue_tail);
      assert (gold_u_close_queue_count == gate_u_close_queue_count);
      assert (gold_u_close_queue_head_valid_q == gate_u_close_queue_head_valid_q);
      assert (gold_u_close_queue_head_late_q == gate_u_close_queue_head_late_q);
      assert (gold_u_close_queue_head_tick_q == gate_u_close_queue_head_tick_q);
      assert (gold_u_close_queue_head_list_q == gate_u_close_queue_head_list_q);
      assert (gold_u_close_queue_due_q == gate_u_close_queue_due_q);
      assert (gold_u_close_queue_clip_q == gate_u_close_queue_clip_q);
      assert (gold_u_close_queue_slot_q == gate_u_close_queue_slot_q);
      assert (gold_u_close_queue_settle == gate_u_close_queue_settle);
      assert (gold_u_close_queue_entries_0_ == gate_u_close_queue_entries_0_);
      assert (gold_u_close_queue_entries_1_ == gate_u_close_queue_entries_1_);
      assert (gold_u_close_queue_entries_2_ == gate_u_close_queue_entries_2_);
      assert (gold_u_close_queue_entries_3_ == gate_u_close_queue_entries_3_);
      assert (gold_u_close_queue_entries_4_ == gate_u_close_queue_entries_4_);
      assert (gold_u_close_queue_entries_5_ == gate_u_close_queue_entries_5_);
      assert (gold_u_close_queue_entries_6_ == gate_u_close_queue_entries_6_);
      assert (gold_u_close_queue_entries_7_ == gate_u_close_queue_entries_7_);
      assert (gold_u_close_queue_entries_8_ == gate_u_close_queue_entries_8_);
      assert (gold_u_close_queue_entries_9_ == gate_u_close_queue_entries_9_);
      assert (gold_u_close_queue_entries_10_ == gate_u_close_queue_entries_10_);
      assert (gold_u_close_queue_entries_11_ == gate_u_close_queue_entries_11_);
      assert (gold_u_close_queue_entries_12_ == gate_u_close_queue_entries_12_);
      assert (gold_u_close_queue_entries_13_ == gate_u_close_queue_entries_13_);
      assert (gold_u_close_queue_entries_14_ == gate_u_close_queue_entries_14_);
      assert (gold_u_close_queue_entries_15_ == gate_u_close_queue_entries_15_);
      assert (gold_u_close_queue_entries_16_ == gate_u_close_queue_entries_16_);
      assert (gold_u_close_queue_entries_17_ == gate_u_close_queue_entries_17_);
      assert (gold_u_close_queue_entries_18_ == gate_u_close_queue_entries_18_);
      assert (gold_u_close_queue_entries_19_ == gate_u_close_queue_entries_19_);
      assert (gold_u_close_queue_entries_20_ == gate_u_close_queue_entries_20_);
      assert (gold_u_close_queue_entries_21_ == gate_u_close_queue_entries_21_);
      assert (gold_u_close_queue_entries_22_ == gate_u_close_queue_entries_22_);
      assert (gold_u_close_queue_entries_23_ == gate_u_close_queue_entries_23_);
      assert (gold_u_close_queue_entries_24_ == gate_u_close_queue_entries_24_);
      assert (gold_u_close_queue_entries_25_ == gate_u_close_queue_entries_25_);
      assert (gold_u_close_queue_entries_26_ == gate_u_close_queue_entries_26_);
      assert (gold_u_close_queue_entries_27_ == gate_u_close_queue_entries_27_);
      assert (gold_u_close_queue_entries_28_ == gate_u_close_queue_entries_28_);
      assert (gold_u_close_queue_entries_29_ == gate_u_close_queue_entries_29_);
      assert (gold_u_close_queue_entries_30_ == gate_u_close_queue_entries_30_);
      assert (gold_u_close_queue_entries_31_ == gate_u_close_queue_entries_31_);
    end
  end

endmodule
