# rg_au_rebuild_ready_q from reset, with au_rebuild_ready held low in reset and
# the cycle after, as mg_audit drives it
# run.sh writes gold.f, gate.f and mg_regs_reset_top.v into the mutant folder

[gold]
read_slang -I gold/rtl/include -f gold.f --top mg_regs
read_verilog mg_regs_reset_top.v
hierarchy -top mg_regs_reset
proc
flatten
memory_map
opt_clean
# only register outputs and ports keep their names
select -set state t:$*dff* %co:+[Q] w:* %i
rename -hide w:* @state x:* %u %d

[gate]
read_slang -I gate/rtl/include -f gate.f --top mg_regs
read_verilog mg_regs_reset_top.v
hierarchy -top mg_regs_reset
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
gold-nomatch unit.rg_au_rebuild_ready_q

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 3
engine smtbmc yices
