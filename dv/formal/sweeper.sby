[tasks]
latency from_idle
latency_cover from_idle
ticks from_ticks gates
ticks_cover from_ticks
close from_close gates
close_cover from_close

[options]
timeout 900
latency: timeout 1800
ticks: timeout 1800
close: timeout 1800
latency: mode bmc
latency: depth 45
latency_cover: mode cover
latency_cover: depth 8
ticks: mode bmc
ticks: depth 40
ticks_cover: mode cover
ticks_cover: depth 8
close: mode bmc
close: depth 32
close_cover: mode cover
close_cover: depth 8

[engines]
latency: smtbmc yices
ticks: abc bmc3
close: abc bmc3
latency_cover: smtbmc yices
ticks_cover: smtbmc yices
close_cover: smtbmc yices

[script]
latency: read_slang -D MG_NO_EVENTS -I . mg_sweeper.v mg_reset_sync.v mg_frontend.v mg_tick_convert.v mg_skid_queue.v mg_fe_place.v mg_fe_ingress.v mg_fe_results.v mg_regs.v mg_errlog.v mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_tick_engine.v mg_time_track.v mg_increment.v mg_registered_increment.v mg_cascade.v mg_close_queue.v mg_session.v mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_audit.v mg_ram_1r1w.v mg_secded_pass.sv mg_sweeper_formal.sv --top mg_sweeper -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
latency_cover: read_slang -D MG_COVER_STIMULUS -D MG_NO_EVENTS -I . mg_sweeper.v mg_reset_sync.v mg_frontend.v mg_tick_convert.v mg_skid_queue.v mg_fe_place.v mg_fe_ingress.v mg_fe_results.v mg_regs.v mg_errlog.v mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_tick_engine.v mg_time_track.v mg_increment.v mg_registered_increment.v mg_cascade.v mg_close_queue.v mg_session.v mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_audit.v mg_ram_1r1w.v mg_secded_pass.sv mg_sweeper_formal.sv --top mg_sweeper -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
ticks: read_slang -I . mg_sweeper.v mg_reset_sync.v mg_frontend.v mg_tick_convert.v mg_skid_queue.v mg_fe_place.v mg_fe_ingress.v mg_fe_results.v mg_regs.v mg_errlog.v mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_tick_engine.v mg_time_track.v mg_increment.v mg_registered_increment.v mg_cascade.v mg_close_queue.v mg_session.v mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_audit.v mg_ram_1r1w.v mg_secded_pass.sv mg_sweeper_formal.sv --top mg_sweeper -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
ticks_cover: read_slang -D MG_COVER_STIMULUS -I . mg_sweeper.v mg_reset_sync.v mg_frontend.v mg_tick_convert.v mg_skid_queue.v mg_fe_place.v mg_fe_ingress.v mg_fe_results.v mg_regs.v mg_errlog.v mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_tick_engine.v mg_time_track.v mg_increment.v mg_registered_increment.v mg_cascade.v mg_close_queue.v mg_session.v mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_audit.v mg_ram_1r1w.v mg_secded_pass.sv mg_sweeper_formal.sv --top mg_sweeper -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
close: read_slang -I . mg_sweeper.v mg_reset_sync.v mg_frontend.v mg_tick_convert.v mg_skid_queue.v mg_fe_place.v mg_fe_ingress.v mg_fe_results.v mg_regs.v mg_errlog.v mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_tick_engine.v mg_time_track.v mg_increment.v mg_registered_increment.v mg_cascade.v mg_close_queue.v mg_session.v mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_audit.v mg_ram_1r1w.v mg_secded_pass.sv mg_sweeper_formal.sv --top mg_sweeper -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
close_cover: read_slang -D MG_COVER_STIMULUS -I . mg_sweeper.v mg_reset_sync.v mg_frontend.v mg_tick_convert.v mg_skid_queue.v mg_fe_place.v mg_fe_ingress.v mg_fe_results.v mg_regs.v mg_errlog.v mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_tick_engine.v mg_time_track.v mg_increment.v mg_registered_increment.v mg_cascade.v mg_close_queue.v mg_session.v mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_audit.v mg_ram_1r1w.v mg_secded_pass.sv mg_sweeper_formal.sv --top mg_sweeper -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
prep -top mg_sweeper
memory_map
opt -fast
async2sync
chformal -lower
from_idle: sim -r sweeper_start.yw -w -q
from_ticks: sim -r sweeper_ticks.yw -w -q
from_close: sim -r sweeper_close.yw -w -q
gates: techmap
gates: opt -fast
gates: setundef -anyseq
latency: chformal -assert -remove c:*a_time_order c:*a_session_order c:*a_no_stale_generation
gates: chformal -assert -remove c:*a_first_request
latency_cover: chformal -cover -remove c:*c_time_* c:*c_session* c:*c_cancel_committed
ticks_cover: chformal -cover -remove c:*c_session* c:*c_first_request_start
close_cover: chformal -cover -remove c:*c_time_* c:*c_cancel_committed c:*c_first_request_start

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
../tests/cases/sweeper_start.yw
../tests/cases/sweeper_ticks.yw
../tests/cases/sweeper_close.yw
