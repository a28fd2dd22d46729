# Miter of the arbiter and its mutant behind one front end, for k-induction from reset

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I gold/rtl/include -f gold.f --top mg_frontend
hierarchy -top mg_frontend
proc
flatten
memory_map
opt_clean
expose mg_frontend/fe_r_session_op mg_frontend/fe_r_valid mg_frontend/fe_r_opcode mg_frontend/fe_r_issue mg_frontend/fe_r_reject mg_frontend/fe_r_snap_begin mg_frontend/fe_r_snap_end
design -stash front
read_slang -I gold/rtl/include -f gold.f --top mg_list_arbiter
proc
expose mg_list_arbiter/le_pair_lock mg_list_arbiter/le_bubble mg_list_arbiter/le_fe_last
rename mg_list_arbiter mg_list_arbiter_gold
design -stash gold
read_slang -I gate/rtl/include -f gate.f --top mg_list_arbiter
proc
expose mg_list_arbiter/le_pair_lock mg_list_arbiter/le_bubble mg_list_arbiter/le_fe_last
rename mg_list_arbiter mg_list_arbiter_gate
design -stash gate
design -copy-from front -as mg_frontend mg_frontend
design -copy-from gold -as mg_list_arbiter_gold mg_list_arbiter_gold
design -copy-from gate -as mg_list_arbiter_gate mg_list_arbiter_gate
read_verilog -formal mg_list_arbiter_bubble_miter.v
prep -top mg_list_arbiter_miter

[files]
gold/rtl gold/rtl
gate/rtl gate/rtl
gold.f
gate.f
mg_list_arbiter_bubble_miter.v
