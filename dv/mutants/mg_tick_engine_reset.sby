# Miter of the module and its reset-value mutant, for k-induction from reset

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I gold/rtl/include gold/rtl/mg_tick_engine.v gold/rtl/mg_time_track.v gold/rtl/mg_cascade.v gold/rtl/mg_close_queue.v gold/rtl/mg_increment.v --top mg_tick_engine
hierarchy -top mg_tick_engine
proc
flatten
memory_map
opt_clean
expose -dff
rename mg_tick_engine mg_tick_engine_gold
design -stash gold
read_slang -I gate/rtl/include gate/rtl/mg_tick_engine.v gate/rtl/mg_time_track.v gate/rtl/mg_cascade.v gate/rtl/mg_close_queue.v gate/rtl/mg_increment.v --top mg_tick_engine
hierarchy -top mg_tick_engine
proc
flatten
memory_map
opt_clean
expose -dff
rename mg_tick_engine mg_tick_engine_gate
design -stash gate
design -copy-from gold -as mg_tick_engine_gold mg_tick_engine_gold
design -copy-from gate -as mg_tick_engine_gate mg_tick_engine_gate
read_verilog -formal mg_tick_engine_reset_miter.v
prep -top mg_tick_engine_miter

[files]
gold/rtl/include gold/rtl/include
gold/rtl/mg_tick_engine.v gold/rtl/mg_tick_engine.v
gold/rtl/mg_time_track.v gold/rtl/mg_time_track.v
gold/rtl/mg_cascade.v gold/rtl/mg_cascade.v
gold/rtl/mg_close_queue.v gold/rtl/mg_close_queue.v
gold/rtl/mg_increment.v gold/rtl/mg_increment.v
gate/rtl/include gate/rtl/include
gate/rtl/mg_tick_engine.v gate/rtl/mg_tick_engine.v
gate/rtl/mg_time_track.v gate/rtl/mg_time_track.v
gate/rtl/mg_cascade.v gate/rtl/mg_cascade.v
gate/rtl/mg_close_queue.v gate/rtl/mg_close_queue.v
gate/rtl/mg_increment.v gate/rtl/mg_increment.v
mg_tick_engine_reset_miter.v
