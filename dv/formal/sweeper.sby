[tasks]
bmc
latency
cover
cover_deep

[options]
timeout 600
latency: timeout 850
bmc: mode bmc
bmc: depth 32
latency: mode bmc
latency: depth 45
cover: mode cover
cover: depth 32
cover_deep: mode cover
cover_deep: depth 50

[engines]
bmc: abc bmc3
latency: smtbmc yices
cover: smtbmc yices
cover_deep: smtbmc yices

[script]
bmc: read_slang -I . mg_sweeper.v mg_reset_sync.v mg_frontend.v mg_tick_convert.v mg_skid_queue.v mg_fe_place.v mg_fe_ingress.v mg_fe_results.v mg_regs.v mg_errlog.v mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_tick_engine.v mg_time_track.v mg_increment.v mg_registered_increment.v mg_cascade.v mg_close_queue.v mg_session.v mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_audit.v mg_ram_1r1w.v mg_secded_pass.sv mg_sweeper_formal.sv --top mg_sweeper -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
latency: read_slang -I . mg_sweeper.v mg_reset_sync.v mg_frontend.v mg_tick_convert.v mg_skid_queue.v mg_fe_place.v mg_fe_ingress.v mg_fe_results.v mg_regs.v mg_errlog.v mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_tick_engine.v mg_time_track.v mg_increment.v mg_registered_increment.v mg_cascade.v mg_close_queue.v mg_session.v mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_audit.v mg_ram_1r1w.v mg_secded_pass.sv mg_sweeper_formal.sv --top mg_sweeper -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
cover: read_slang -D MG_COVER_STIMULUS -I . mg_sweeper.v mg_reset_sync.v mg_frontend.v mg_tick_convert.v mg_skid_queue.v mg_fe_place.v mg_fe_ingress.v mg_fe_results.v mg_regs.v mg_errlog.v mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_tick_engine.v mg_time_track.v mg_increment.v mg_registered_increment.v mg_cascade.v mg_close_queue.v mg_session.v mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_audit.v mg_ram_1r1w.v mg_secded_pass.sv mg_sweeper_formal.sv --top mg_sweeper -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
cover_deep: read_slang -D MG_COVER_STIMULUS -I . mg_sweeper.v mg_reset_sync.v mg_frontend.v mg_tick_convert.v mg_skid_queue.v mg_fe_place.v mg_fe_ingress.v mg_fe_results.v mg_regs.v mg_errlog.v mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_tick_engine.v mg_time_track.v mg_increment.v mg_registered_increment.v mg_cascade.v mg_close_queue.v mg_session.v mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_audit.v mg_ram_1r1w.v mg_secded_pass.sv mg_sweeper_formal.sv --top mg_sweeper -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
prep -top mg_sweeper
memory_map
opt -fast
async2sync
chformal -lower
sim -r sweeper_start.yw -w -q
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq
bmc: chformal -assert -remove c:*a_first_request
latency: chformal -assert -remove c:*a_time_order c:*a_session_order c:*a_no_stale_generation
cover: chformal -cover -remove c:*c_time_two_ticks c:*c_session*
cover_deep: chformal -cover -remove c:*c_first_request_start c:*c_cancel_committed c:*c_time_one_slot

[files]
../../rtl/mg_sweeper.v
../../rtl/mg_reset_sync.v
../../rtl/mg_frontend.v
../../rtl/mg_tick_convert.v
../../rtl/mg_skid_queue.v
../../rtl/mg_fe_place.v
../../rtl/mg_fe_ingress.v
../../rtl/mg_fe_results.v
../../rtl/mg_regs.v
../../rtl/mg_errlog.v
../../rtl/mg_list_engine.v
../../rtl/mg_list_arbiter.v
../../rtl/mg_list_scoreboard.v
../../rtl/mg_list_pipe.v
../../rtl/mg_list_stage_regs.v
../../rtl/mg_list_issue.v
../../rtl/mg_list_node_correct.v
../../rtl/mg_list_entry_correct.v
../../rtl/mg_list_write_record.v
../../rtl/mg_list_execute.v
../../rtl/mg_list_forward_node.v
../../rtl/mg_list_forward_entry.v
../../rtl/mg_node_store.v
../../rtl/mg_slot_table.v
../../rtl/mg_fns.v
../../rtl/mg_tick_engine.v
../../rtl/mg_time_track.v
../../rtl/mg_increment.v
../../rtl/mg_registered_increment.v
../../rtl/mg_cascade.v
../../rtl/mg_close_queue.v
../../rtl/mg_session.v
../../rtl/mg_emitter.v
../../rtl/mg_drain.v
../../rtl/mg_due_queue.v
../../rtl/mg_prefetch.v
../../rtl/mg_window.v
../../rtl/mg_audit.v
../../rtl/ram/sim/mg_ram_1r1w.v
../../rtl/include/mg_defs.vh
../../rtl/include/mg_func.vh
../../rtl/include/mg_regs.vh
mg_secded_pass.sv
mg_sweeper_formal.sv
sweeper_start.yw
