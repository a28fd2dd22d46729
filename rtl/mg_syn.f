rtl/mg_sweeper.v
rtl/mg_reset_sync.v
rtl/mg_frontend.v
rtl/mg_tick_convert.v
rtl/mg_skid_queue.v
rtl/mg_fe_place.v
rtl/mg_fe_ingress.v
rtl/mg_fe_results.v
rtl/mg_regs.v
rtl/mg_errlog.v
rtl/mg_list_engine.v
rtl/mg_list_arbiter.v
rtl/mg_list_scoreboard.v
rtl/mg_list_issue.v
rtl/mg_list_pipe.v
rtl/mg_list_stage_regs.v
rtl/mg_list_node_correct.v
rtl/mg_list_entry_correct.v
rtl/mg_list_write_record.v
rtl/mg_list_execute.v
rtl/mg_list_forward_node.v
rtl/mg_list_forward_entry.v
rtl/mg_node_store.v
rtl/mg_slot_table.v
rtl/mg_fns.v
rtl/mg_secded_enc.v
rtl/mg_secded_dec.v
rtl/mg_tick_engine.v
rtl/mg_time_track.v
rtl/mg_increment.v
rtl/mg_registered_increment.v
rtl/mg_cascade.v
rtl/mg_close_queue.v
rtl/mg_session.v
rtl/mg_emitter.v
rtl/mg_drain.v
rtl/mg_due_queue.v
rtl/mg_prefetch.v
rtl/mg_window.v
rtl/mg_audit.v
rtl/ram/asap7/mg_ram_1r1w.v
