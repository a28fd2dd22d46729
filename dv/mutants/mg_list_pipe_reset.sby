# Miter of the module and its reset-value mutant, for k-induction from reset

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I gold/rtl/include gold/rtl/mg_list_pipe.v gold/rtl/mg_list_node_correct.v gold/rtl/mg_list_forward_node.v gold/rtl/mg_list_entry_correct.v gold/rtl/mg_list_forward_entry.v gold/rtl/mg_list_execute.v gold/rtl/mg_list_write_record.v --top mg_list_pipe
hierarchy -top mg_list_pipe
proc
flatten
memory_map
opt_clean
expose -dff
rename mg_list_pipe mg_list_pipe_gold
design -stash gold
read_slang -I gate/rtl/include gate/rtl/mg_list_pipe.v gate/rtl/mg_list_node_correct.v gate/rtl/mg_list_forward_node.v gate/rtl/mg_list_entry_correct.v gate/rtl/mg_list_forward_entry.v gate/rtl/mg_list_execute.v gate/rtl/mg_list_write_record.v --top mg_list_pipe
hierarchy -top mg_list_pipe
proc
flatten
memory_map
opt_clean
expose -dff
rename mg_list_pipe mg_list_pipe_gate
design -stash gate
design -copy-from gold -as mg_list_pipe_gold mg_list_pipe_gold
design -copy-from gate -as mg_list_pipe_gate mg_list_pipe_gate
read_verilog -formal mg_list_pipe_reset_miter.v
prep -top mg_list_pipe_miter

[files]
gold/rtl/include gold/rtl/include
gold/rtl/mg_list_pipe.v gold/rtl/mg_list_pipe.v
gold/rtl/mg_list_node_correct.v gold/rtl/mg_list_node_correct.v
gold/rtl/mg_list_forward_node.v gold/rtl/mg_list_forward_node.v
gold/rtl/mg_list_entry_correct.v gold/rtl/mg_list_entry_correct.v
gold/rtl/mg_list_forward_entry.v gold/rtl/mg_list_forward_entry.v
gold/rtl/mg_list_execute.v gold/rtl/mg_list_execute.v
gold/rtl/mg_list_write_record.v gold/rtl/mg_list_write_record.v
gate/rtl/include gate/rtl/include
gate/rtl/mg_list_pipe.v gate/rtl/mg_list_pipe.v
gate/rtl/mg_list_node_correct.v gate/rtl/mg_list_node_correct.v
gate/rtl/mg_list_forward_node.v gate/rtl/mg_list_forward_node.v
gate/rtl/mg_list_entry_correct.v gate/rtl/mg_list_entry_correct.v
gate/rtl/mg_list_forward_entry.v gate/rtl/mg_list_forward_entry.v
gate/rtl/mg_list_execute.v gate/rtl/mg_list_execute.v
gate/rtl/mg_list_write_record.v gate/rtl/mg_list_write_record.v
mg_list_pipe_reset_miter.v
