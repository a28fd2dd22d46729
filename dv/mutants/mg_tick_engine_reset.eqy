# te_op_chain_q from reset, with te_op_chain shown only while te_op_valid is
# asserted, because the list engine reads it only then
# run.sh writes gold.f, gate.f and mg_tick_engine_reset_top.v into the mutant folder

[gold]
read_slang -I gold/rtl/include -f gold.f --top mg_tick_engine
read_verilog mg_tick_engine_reset_top.v
hierarchy -top mg_tick_engine_reset
proc
flatten
memory_map
opt_clean
# only register outputs and ports keep their names
select -set state t:$*dff* %co:+[Q] w:* %i
rename -hide w:* @state x:* %u %d

[gate]
read_slang -I gate/rtl/include -f gate.f --top mg_tick_engine
read_verilog mg_tick_engine_reset_top.v
hierarchy -top mg_tick_engine_reset
proc
flatten
memory_map
opt_clean
# only register outputs and ports keep their names
select -set state t:$*dff* %co:+[Q] w:* %i
rename -hide w:* @state x:* %u %d

# the reset of the top and the planted register stay unmatched
[match *]
gold-nomatch reset_*
gold-nomatch unit.te_op_chain_q

# te_op_chain, te_op_valid and its register are proved in one partition,
# so that te_op_valid there is not a free cut point.
[collect *]
group te_op_valid te_op_chain
group te_op_valid unit.te_op_valid_q

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
