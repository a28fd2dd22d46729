[tasks]
members: bmc
chain: bmc
pipeline: bmc
cover
pop_order: bmc pop
pop_cover: pop

[options]
bmc: mode bmc
cover: mode cover
pop_cover: mode cover
~pop: depth 12
pop: depth 20
members: timeout 1200
chain: timeout 1800
pipeline: timeout 900
cover: timeout 600
pop_order: timeout 900
pop_cover: timeout 600

[engines]
smtbmc bitwuzla

[script]
members: read_slang -G GROUP=1 -I . mg_list_formal.sv mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_secded_pass.sv mg_ram_1r1w.v --top mg_list_formal
chain: read_slang -G GROUP=2 -I . mg_list_formal.sv mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_secded_pass.sv mg_ram_1r1w.v --top mg_list_formal
pipeline: read_slang -G GROUP=3 -I . mg_list_formal.sv mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_secded_pass.sv mg_ram_1r1w.v --top mg_list_formal
cover: read_slang -I . mg_list_formal.sv mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_secded_pass.sv mg_ram_1r1w.v --top mg_list_formal
pop: read_slang -G GROUP=4 -I . mg_list_formal.sv mg_list_engine.v mg_list_arbiter.v mg_list_scoreboard.v mg_list_pipe.v mg_list_stage_regs.v mg_list_issue.v mg_list_node_correct.v mg_list_entry_correct.v mg_list_write_record.v mg_list_execute.v mg_list_forward_node.v mg_list_forward_entry.v mg_node_store.v mg_slot_table.v mg_fns.v mg_secded_pass.sv mg_ram_1r1w.v --top mg_list_formal
prep -top mg_list_formal
memory_map
opt -fast

[files]
mg_list_formal.sv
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
mg_secded_pass.sv
../../rtl/ram/sim/mg_ram_1r1w.v
../../rtl/include/mg_defs.vh
../../rtl/include/mg_func.vh
