#include "tb_tests.h"

namespace tb {

// tb_tests_frontend.cpp
void test_smoke(Env& env);
void test_errors(Env& env);
void test_framing(Env& env);
void test_framing_before_enable(Env& env);
void test_errlog_overflow(Env& env);
void test_protocol(Env& env);
void test_cover_window_full(Env& env);
void test_classes(Env& env);
void test_disable(Env& env);
void test_levels_drain(Env& env);
void test_levels_during_drain(Env& env);
void test_errlog_timing(Env& env);
void test_rejected_amend_keeps_order(Env& env);
void test_error_precedence(Env& env);
void test_event_reserved_fields(Env& env);
void test_errlog_entry_order(Env& env);
void test_errlog_same_cycle(Env& env);

// tb_tests_registers.cpp
void test_registers(Env& env);
void test_counter_clear(Env& env);
void test_apb_unmapped_reserved(Env& env);
void test_irq_w1c_bits(Env& env);
void test_apb_setup_after_reset(Env& env);

// tb_tests_traffic.cpp
void test_mix_basic(Env& env);
void test_mix_half(Env& env);
void test_mix_random(Env& env);
void test_mix_withhold(Env& env);
void test_mix_sessions(Env& env);
void test_mix_close_ticks(Env& env);
void test_mix_errors(Env& env);
void test_reset_traffic(Env& env);
void test_dual(Env& env);
void test_dual_close_ticks(Env& env);
void test_close_replicas(Env& env);
void test_random_release(Env& env);

// tb_tests_races.cpp
void test_race_cancel(Env& env);
void test_amend_repop(Env& env);
void test_cover_reply_with_cancel(Env& env);
void test_stale_overtake(Env& env);
void test_withdrawn_request(Env& env);
void test_amend_then_stale_cancel(Env& env);
void test_accept_amend_behind(Env& env);
void test_accept_refiled_second(Env& env);
void test_pair_fault_hold(Env& env);
void test_pair_fault_hold_insert(Env& env);
void test_kill_waiting_request(Env& env);
void test_amend_accept_amend_reuse(Env& env);
void test_refused_insert_second_request(Env& env);

// tb_tests_reuse.cpp
void test_reuse_after_accept(Env& env);
void test_model_reuse_before_unlink(Env& env);
void test_model_reuse_in_repop(Env& env);
void test_stale_reuse(Env& env);
void test_repop_reuse_early(Env& env);
void test_reuse_refiled_linked(Env& env);
void test_handle_reuse_after_stale(Env& env);
void test_accept_refiled_wrap(Env& env);
void test_reuse_during_drain(Env& env);
void test_reuse_race_random(Env& env);
void test_reuse_ahead_of_unlink(Env& env);
void test_insert_before_accept(Env& env);

// tb_tests_sessions.cpp
void test_close_roll(Env& env);
void test_roll32(Env& env);
void test_gtd_offsets(Env& env);
void test_roll_pool(Env& env);
void test_close_vs_tick(Env& env);
void test_close_timing(Env& env);
void test_ninth_close(Env& env);
void test_session_burst(Env& env);
void test_session_inserts(Env& env);
void test_close_past_horizon(Env& env);
void test_roll_pool_closed(Env& env);
void test_roll_precedence(Env& env);
void test_roll_date_wrap(Env& env);
void test_pool_empty_close(Env& env);

// tb_tests_time.cpp
void test_step_l1(Env& env);
void test_step_l2(Env& env);
void test_horizon_empty(Env& env);
void test_horizon_sparse(Env& env);
void test_backward(Env& env);
void test_near_cur(Env& env);
void test_cover_page_steps(Env& env);
void test_cover_horizon_step(Env& env);
void test_level1_orders(Env& env);
void test_amend_cascade(Env& env);
void test_cover_cascade_l3(Env& env);
void test_page_end_drain(Env& env);
void test_skip_insert(Env& env);
void test_tick_high_bits(Env& env);
void test_amend_l3_cascade(Env& env);
void test_amend_near_cur(Env& env);

// tb_tests_far_time.cpp
void test_far_time_backward(Env& env);
void test_far_time_forward(Env& env);
void test_far_time_held(Env& env);

// tb_tests_recovery.cpp
void test_ecc_single(Env& env);
void test_ecc_double(Env& env);
void test_cover_fault_emitter(Env& env);
void test_cover_fault_snapshot(Env& env);
void test_rebuild_due(Env& env);
void test_rebuild_cascade(Env& env);
void test_rebuild_drain(Env& env);
void test_rebuild_slot(Env& env);
void test_rebuild_tick(Env& env);
void test_rebuild_events(Env& env);
void test_rebuild_tvalid_held(Env& env);
void test_close_in_fault(Env& env);
void test_roll_in_fault(Env& env);
void test_roll_before_fault(Env& env);
void test_rebuild_prefetch_day(Env& env);
void test_rebuild_prefetch_time(Env& env);
void test_fault_session_stream(Env& env);
void test_rebuild_close_stream(Env& env);
void test_rebuild_close_pause(Env& env);
void test_errlog_after_fault(Env& env);
void test_reset_in_rebuild(Env& env);
void test_not_enabled_in_fault(Env& env);
void test_fault_info_first(Env& env);
void test_fault_info_snapshot(Env& env);
void test_fault_info_second(Env& env);
void test_rebuild_req_outside_fault(Env& env);

// tb_tests_snapshot.cpp
void test_rebuild_gtd_today(Env& env);
void test_abandoned_replies(Env& env);
void test_abandoned_day_orders(Env& env);
void test_overdue_pair(Env& env);
void test_cover_snap_abandons(Env& env);
void test_snap_misplaced(Env& env);
void test_rebuild_overdue_key(Env& env);
void test_overdue_pool_return(Env& env);
void test_snap_duplicate_overdue(Env& env);
void test_overdue_sparse_grant(Env& env);
void test_overdue_sparse_stretch(Env& env);
void test_overdue_sparse_rare(Env& env);
void test_snap_rejects_mixed(Env& env);

// tb_tests_scrub.cpp
void test_scrub_count(Env& env);
void test_scrub_back_pointer(Env& env);
void test_scrub_correct(Env& env);
void test_scrub_double(Env& env);
void test_scrub_traffic(Env& env);
void test_scrub_long_list(Env& env);
void test_scrub_round_inserts(Env& env);
void test_scrub_round_cascade(Env& env);
void test_scrub_round_drain(Env& env);
void test_scrub_stop(Env& env);
void test_scrub_guarded(Env& env);
void test_scrub_enable_in_init(Env& env);
void test_scrub_cancel_paused(Env& env);
void test_scrub_step_spacing(Env& env);
void test_scrub_round_restart(Env& env);

// tb_tests_close_order.cpp
void test_close_late_behind(Env& env);
void test_close_tick_order(Env& env);
void test_close_no_forced(Env& env);
void test_close_kept_rebuild(Env& env);
void test_close_queue_full(Env& env);
void test_close_tick_wrap(Env& env);
void test_close_next_page(Env& env);
void test_close_push_sweep(Env& env);

// tb_tests_perf.cpp
void test_perf_event_rate(Env& env);
void test_perf_event_rate_scrub(Env& env);
void test_perf_first_request(Env& env);
void test_perf_drain(Env& env);
void test_rebuild(Env& env);
void test_perf_first_request_pages(Env& env);
void test_perf_rebuild_close(Env& env);

const std::vector<TestEntry>& test_registry() {
  static const std::vector<TestEntry> tests = {
      {"smoke", test_smoke, false, 400000},
      {"registers", test_registers, false, 400000},
      {"errors", test_errors, false, 600000},
      {"framing", test_framing, false, 400000},
      {"errlog_overflow", test_errlog_overflow, false, 400000},
      {"protocol", test_protocol, false, 400000},
      {"classes", test_classes, false, 600000},
      {"mix_basic", test_mix_basic, false, 1500000},
      {"mix_half", test_mix_half, false, 1500000},
      {"mix_random", test_mix_random, false, 1500000},
      {"mix_withhold", test_mix_withhold, false, 1500000},
      {"mix_sessions", test_mix_sessions, false, 1500000},
      {"mix_errors", test_mix_errors, false, 1500000},
      {"mix_close_ticks", test_mix_close_ticks, false, 1500000},
      {"reset_traffic", test_reset_traffic, false, 1500000},
      {"race_cancel", test_race_cancel, false, 3000000},
      {"amend_cascade", test_amend_cascade, false, 2000000},
      {"step_l1", test_step_l1, false, 1000000},
      {"step_l2", test_step_l2, false, 1000000},
      {"horizon_empty", test_horizon_empty, false, 3000000},
      {"horizon_sparse", test_horizon_sparse, false, 3000000},
      {"backward", test_backward, false, 1000000},
      {"close_roll", test_close_roll, false, 400000},
      {"roll32", test_roll32, false, 800000},
      {"gtd_offsets", test_gtd_offsets, false, 400000},
      {"roll_pool", test_roll_pool, false, 800000},
      {"near_cur", test_near_cur, false, 1000000},
      {"close_vs_tick", test_close_vs_tick, false, 800000},
      {"dual", test_dual, true, 1500000},
      {"dual_close_ticks", test_dual_close_ticks, true, 1500000},
      {"close_timing", test_close_timing, false, 1000000},
      {"perf_event_rate", test_perf_event_rate, false, 1500000},
      {"perf_first_request", test_perf_first_request, false, 1500000},
      {"perf_drain", test_perf_drain, false, 800000},
      {"rebuild", test_rebuild, false, 1200000},
      {"rebuild_due", test_rebuild_due, false, 600000},
      {"rebuild_cascade", test_rebuild_cascade, false, 1000000},
      {"rebuild_tick", test_rebuild_tick, false, 600000},
      {"rebuild_events", test_rebuild_events, false, 600000},
      {"rebuild_drain", test_rebuild_drain, false, 600000},
      {"rebuild_slot", test_rebuild_slot, false, 600000},
      {"rebuild_gtd_today", test_rebuild_gtd_today, false, 600000},
      {"disable", test_disable, false, 600000},
      {"amend_repop", test_amend_repop, false, 600000},
      {"page_end_drain", test_page_end_drain, false, 1000000},
      {"skip_insert", test_skip_insert, false, 1000000},
      {"reuse_after_accept", test_reuse_after_accept, false, 600000},
      {"ecc_single", test_ecc_single, false, 600000},
      {"ecc_double", test_ecc_double, false, 400000},
      {"stale_overtake", test_stale_overtake, false, 600000},
      {"close_in_fault", test_close_in_fault, false, 800000},
      {"roll_in_fault", test_roll_in_fault, false, 800000},
      {"roll_before_fault", test_roll_before_fault, false, 800000},
      {"rebuild_prefetch_day", test_rebuild_prefetch_day, false, 800000},
      {"rebuild_prefetch_time", test_rebuild_prefetch_time, false, 800000},
      {"close_replicas", test_close_replicas, true, 2000000},
      {"withdrawn_request", test_withdrawn_request, false, 600000},
      {"scrub_count", test_scrub_count, false, 30000000},
      {"scrub_back_pointer", test_scrub_back_pointer, false, 30000000},
      {"scrub_correct", test_scrub_correct, false, 40000000},
      {"scrub_double", test_scrub_double, false, 30000000},
      {"scrub_traffic", test_scrub_traffic, false, 60000000},
      {"scrub_long_list", test_scrub_long_list, false, 45000000},
      {"scrub_stop", test_scrub_stop, false, 67000000},
      {"perf_first_request_pages", test_perf_first_request_pages, false, 3000000},
      {"model_reuse_before_unlink", test_model_reuse_before_unlink, false, 800000},
      {"model_reuse_in_repop", test_model_reuse_in_repop, false, 800000},
      {"abandoned_replies", test_abandoned_replies, false, 400000},
      {"framing_before_enable", test_framing_before_enable, false, 200000},
      {"abandoned_day_orders", test_abandoned_day_orders, false, 400000},
      {"level1_orders", test_level1_orders, false, 200000},
      {"session_burst", test_session_burst, false, 200000},
      {"stale_reuse", test_stale_reuse, false, 1500000},
      {"repop_reuse_early", test_repop_reuse_early, false, 1500000},
      {"reuse_refiled_linked", test_reuse_refiled_linked, false, 1500000},
      {"fault_session_stream", test_fault_session_stream, false, 1000000},
      {"levels_drain", test_levels_drain, false, 600000},
      {"handle_reuse_after_stale", test_handle_reuse_after_stale, false, 1300000},
      {"ninth_close", test_ninth_close, false, 220000},
      {"levels_during_drain", test_levels_during_drain, false, 230000},
      {"rebuild_close_stream", test_rebuild_close_stream, false, 1350000},
      {"rebuild_close_pause", test_rebuild_close_pause, false, 1350000},
      {"random_release", test_random_release, false, 900000},
      {"cover_page_steps", test_cover_page_steps, false, 600000},
      {"cover_window_full", test_cover_window_full, false, 600000},
      {"cover_reply_with_cancel", test_cover_reply_with_cancel, false, 600000},
      {"cover_fault_emitter", test_cover_fault_emitter, false, 800000},
      {"cover_snap_abandons", test_cover_snap_abandons, false, 800000},
      {"cover_fault_snapshot", test_cover_fault_snapshot, false, 1000000},
      {"cover_horizon_step", test_cover_horizon_step, false, 600000},
      {"cover_cascade_l3", test_cover_cascade_l3, false, 600000},
      {"snap_misplaced", test_snap_misplaced, false, 1200000},
      {"errlog_after_fault", test_errlog_after_fault, false, 400000},
      {"rebuild_overdue_key", test_rebuild_overdue_key, false, 420000},
      {"amend_then_stale_cancel", test_amend_then_stale_cancel, false, 900000},
      {"session_inserts", test_session_inserts, false, 400000},
      {"overdue_pair", test_overdue_pair, false, 400000},
      {"overdue_sparse_grant", test_overdue_sparse_grant, false, 400000},
      {"overdue_sparse_stretch", test_overdue_sparse_stretch, false, 500000},
      {"overdue_sparse_rare", test_overdue_sparse_rare, false, 400000},
      {"reuse_during_drain", test_reuse_during_drain, false, 600000},
      {"reuse_race_random", test_reuse_race_random, false, 600000},
      {"accept_refiled_wrap", test_accept_refiled_wrap, false, 600000},
      {"accept_amend_behind", test_accept_amend_behind, false, 1000000},
      {"rebuild_tvalid_held", test_rebuild_tvalid_held, false, 400000},
      {"accept_refiled_second", test_accept_refiled_second, false, 300000},
      {"perf_rebuild_close", test_perf_rebuild_close, false, 1100000},
      {"reuse_ahead_of_unlink", test_reuse_ahead_of_unlink, false, 1500000},
      {"pair_fault_hold", test_pair_fault_hold, false, 2000000},
      {"errlog_timing", test_errlog_timing, false, 400000},
      {"overdue_pool_return", test_overdue_pool_return, false, 600000},
      {"snap_duplicate_overdue", test_snap_duplicate_overdue, false, 600000},
      {"pair_fault_hold_insert", test_pair_fault_hold_insert, false, 2500000},
      {"scrub_round_inserts", test_scrub_round_inserts, false, 1200000},
      {"scrub_round_cascade", test_scrub_round_cascade, false, 1200000},
      {"scrub_round_drain", test_scrub_round_drain, false, 1200000},
      {"kill_waiting_request", test_kill_waiting_request, false, 600000},
      {"scrub_guarded", test_scrub_guarded, false, 3000000},
      {"scrub_enable_in_init", test_scrub_enable_in_init, false, 3000000},
      {"scrub_cancel_paused", test_scrub_cancel_paused, false, 3000000},
      {"amend_accept_amend_reuse", test_amend_accept_amend_reuse, false, 1500000},
      {"apb_setup_after_reset", test_apb_setup_after_reset, false, 1500000},
      {"refused_insert_second_request", test_refused_insert_second_request, false, 400000},
      {"rejected_amend_keeps_order", test_rejected_amend_keeps_order, false, 400000},
      {"error_precedence", test_error_precedence, false, 600000},
      {"event_reserved_fields", test_event_reserved_fields, false, 400000},
      {"errlog_entry_order", test_errlog_entry_order, false, 400000},
      {"close_past_horizon", test_close_past_horizon, false, 3000000},
      {"roll_pool_closed", test_roll_pool_closed, false, 600000},
      {"tick_high_bits", test_tick_high_bits, false, 400000},
      {"far_time_backward", test_far_time_backward, false, 400000},
      {"far_time_forward", test_far_time_forward, false, 600000},
      {"far_time_held", test_far_time_held, false, 400000},
      {"counter_clear", test_counter_clear, false, 1000000},
      {"fault_info_second", test_fault_info_second, false, 1500000},

      {"amend_l3_cascade", test_amend_l3_cascade, false, 800000},
      {"perf_event_rate_scrub", test_perf_event_rate_scrub, false, 800000},
      {"reset_in_rebuild", test_reset_in_rebuild, false, 1500000},
      {"snap_rejects_mixed", test_snap_rejects_mixed, false, 1000000},
      {"errlog_same_cycle", test_errlog_same_cycle, false, 400000},
      {"roll_precedence", test_roll_precedence, false, 600000},
      {"not_enabled_in_fault", test_not_enabled_in_fault, false, 1000000},
      {"fault_info_first", test_fault_info_first, false, 1500000},
      {"fault_info_snapshot", test_fault_info_snapshot, false, 1500000},
      {"scrub_step_spacing", test_scrub_step_spacing, false, 800000},
      {"scrub_round_restart", test_scrub_round_restart, false, 1500000},
      {"apb_unmapped_reserved", test_apb_unmapped_reserved, false, 400000},
      {"irq_w1c_bits", test_irq_w1c_bits, false, 800000},
      {"roll_date_wrap", test_roll_date_wrap, false, 800000},
      {"pool_empty_close", test_pool_empty_close, false, 600000},
      {"insert_before_accept", test_insert_before_accept, false, 600000},
      {"amend_near_cur", test_amend_near_cur, false, 500000},
      {"rebuild_req_outside_fault", test_rebuild_req_outside_fault, false, 1500000},

      {"close_late_behind", test_close_late_behind, false, 400000},
      {"close_tick_order", test_close_tick_order, false, 400000},
      {"close_no_forced", test_close_no_forced, false, 400000},
      {"close_kept_rebuild", test_close_kept_rebuild, false, 600000},
      {"close_queue_full", test_close_queue_full, false, 1000000},
      {"close_tick_wrap", test_close_tick_wrap, false, 400000},
      {"close_next_page", test_close_next_page, false, 400000},
      {"close_push_sweep", test_close_push_sweep, false, 1000000},
  };
  return tests;
}

}  // namespace tb
