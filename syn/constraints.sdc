# mg_sweeper and its layout units, 600 MHz

# ASAP7 libraries count time in picoseconds.
set clk_period 1667
set clk_io_pct 0.3
set clk_flop_pct 0.1

create_clock -name clk -period $clk_period [get_ports clk]

# IO budget
# Every port of the block is registered on the other side by logic of the same
# clock, so we give that logic 30 % of the period and keep 70 % for our own
# paths. A layout unit gets the same budget at its own ports unless they are
# listed below.
set io_delay [expr {$clk_period * $clk_io_pct}]
set_input_delay -max $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_delay -clock clk [all_outputs]

# Hold at the ports
# The driving flop of an input launches no earlier than the clock edge, so the
# earliest arrival is 0, and its clock-to-Q (at least 33 ps at BC) is not
# counted. The capturing flop of an output needs its hold time, at most 6 ps in
# the platform's BC flop tables, which we round up to 10 ps.
set io_min_in 0
set io_min_out -10
set_input_delay -min $io_min_in -clock clk [all_inputs -no_clocks]
set_output_delay -min $io_min_out -clock clk [all_outputs]

# In the block, rst_n only clears the two flops of mg_reset_sync, which release
# the internal reset two edges later, so it has no timing to meet. In a unit,
# rst_n is that internal reset. Its release time depends on the reset tree of
# the whole block, which a unit does not have, so it is not timed there either.
set_false_path -from [get_ports rst_n]

# Unit ports that meet a flop
# A unit input that mg_sweeper drives straight from a flop or macro of another
# unit, and a unit output that every unit receiving it captures straight in
# flops, get 10 % of the period. Straight means through wires only, and a flop
# with an enable or a synchronous reset does not capture straight. These are
# budgets for the unit layouts only, because make synth still times every path
# between units whole on the block. The lists are printed by make pnr-ports,
# and make pnr stops when they differ from the RTL.
set flop_inputs(frontend) {
  au_init_done au_pipe_wait au_rebuild_ready au_recovering au_snapshot
  em_l0_queued le_res_src le_res_valid rg_enable ss_bucket_drained
  ss_bucket_list ss_date ss_open ss_overdue_list ss_overdue_valid ss_pool_free
  ss_prev_age ss_prev_dated ss_prev_list ss_prev_valid ss_reopen_age
  ss_reopen_valid ss_ring_list te_cur te_edge_ns te_f0 te_f1 te_f2 te_now_tick
}
set flop_outputs(frontend) {
  fe_cnt_event fe_cnt_reject fe_cnt_stale fe_op_arrived
}
set flop_inputs(emitter) {
  au_hold fe_evt_settled fe_op_arrived fe_reuse_node fe_reused fe_reused_slot
  fe_snap_begin fe_snap_end le_due_list le_em_order_s4 le_kill_amend le_kill_gen
  le_kill_node le_q_gen le_q_node le_res_code le_res_node le_res_src
  le_res_valid s_evt_tready ss_overdue_list ss_overdue_valid te_cur
}
set flop_outputs(emitter) {
  em_cnt_accept em_cnt_dropped em_cnt_request em_cnt_stale_reject em_l0_pending
  em_l0_room
}
set flop_inputs(tick_engine) {
  au_hold au_init_done le_res_code le_res_src le_res_valid rg_enable
  ss_bucket_list st_co_entry st_fns_found st_fns_index st_fns_valid
}
set flop_outputs(tick_engine) {}
set flop_inputs(session) {
  em_pool_ret_list em_pool_ret_valid fe_snap_begin fe_snap_end rg_date_wdata
}
set flop_outputs(session) {}
set flop_inputs(regs) {
  au_cnt_scrub_list au_cnt_scrub_mismatch au_fault au_fault_info au_init_done
  au_rebuild_ready au_snapshot em_cnt_accept em_cnt_dropped em_cnt_protocol
  em_cnt_request em_cnt_stale_reject em_due_unretired em_win_level fe_cnt_event
  fe_cnt_reject fe_cnt_stale fe_log_class fe_log_code fe_log_date fe_log_gen
  fe_log_handle fe_log_index fe_log_opcode fe_log_session fe_log_valid
  fe_skid_level ss_date ss_open ss_pool_free te_cur te_now_tick
}
set flop_outputs(regs) {}
set flop_inputs(slot_table) {
  le_st_co_entry le_st_co_reg le_st_co_we le_st_rd_list le_st_wr_en
  le_st_wr_entry le_st_wr_kind le_st_wr_list le_st_wr_reg te_st_fns_level
  te_st_fns_req te_st_fns_start
}
set flop_outputs(slot_table) {}
set flop_inputs(list_engine) {
  au_hold au_op_guard au_walk_mark au_walk_prev au_walk_prev_valid em_op_chain
  em_op_code em_op_first em_op_gen em_op_list em_op_node em_op_valid
  fe_near_full fe_op_amend fe_op_class fe_op_code fe_op_key fe_op_list
  fe_op_node fe_op_pair fe_urgent st_co_entry st_co_list st_co_valid te_op_chain
  te_op_chk te_op_chk_hi te_op_chk_lo te_op_code te_op_first te_op_list
  te_op_node
}
set flop_outputs(list_engine) {
  le_iss_class le_iss_src le_res_last le_res_list le_res_mark le_res_node
  le_uncorrectable le_walk_append le_walk_checkout le_walk_head le_walk_mark
  le_walk_next le_walk_prev le_walk_tail le_walk_unlink
}
set flop_inputs(node_store) {
  le_ns_info_addr le_ns_info_data le_ns_info_we le_ns_next_addr le_ns_next_data
  le_ns_next_we le_ns_prev_addr le_ns_prev_data le_ns_prev_we le_ns_rd_node
}
set flop_outputs(node_store) {}
set flop_inputs(audit) {
  fe_snap_begin fe_snap_end le_res_code le_res_node le_res_src le_res_valid
  rg_rebuild_req rg_scrub_en rg_scrub_interval te_time_locked
}
set flop_outputs(audit) {
  au_cnt_scrub_list
}

set unit_name [regsub {^mg_} [current_design] {}]
if {[info exists flop_inputs($unit_name)]} {
  set flop_delay [expr {$clk_period * $clk_flop_pct}]
  if {[llength $flop_inputs($unit_name)] > 0} {
    set_input_delay -max $flop_delay -clock clk [get_ports $flop_inputs($unit_name)]
  }
  if {[llength $flop_outputs($unit_name)] > 0} {
    set_output_delay -max $flop_delay -clock clk [get_ports $flop_outputs($unit_name)]
  }
}
