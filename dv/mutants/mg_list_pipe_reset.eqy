# le_next_s4 from reset, with le_walk_next shown only while le_walk_unlink is
# asserted, le_st_co_entry only while le_st_co_we is and le_res_head only
# while le_res_valid is, because every reader of each looks at it only then
# run.sh writes gold.f, gate.f and mg_list_pipe_reset_top.v into the mutant folder

[gold]
read_slang -I gold/rtl/include -f gold.f --top mg_list_pipe
read_verilog mg_list_pipe_reset_top.v
hierarchy -top mg_list_pipe_reset
proc
flatten
memory_map
opt_clean
# only register outputs and ports keep their names
select -set state t:$*dff* %co:+[Q] w:* %i
rename -hide w:* @state x:* %u %d

[gate]
read_slang -I gate/rtl/include -f gate.f --top mg_list_pipe
read_verilog mg_list_pipe_reset_top.v
hierarchy -top mg_list_pipe_reset
proc
flatten
memory_map
opt_clean
# only register outputs and ports keep their names
select -set state t:$*dff* %co:+[Q] w:* %i
rename -hide w:* @state x:* %u %d

# the reset of the top, the planted register and its copies down the
# pipeline stay unmatched
[match *]
gold-nomatch reset_*
gold-nomatch unit.u_stage_regs.le_next_s4
gold-nomatch unit.u_stage_regs.le_next_s5
gold-nomatch unit.u_write_record.le_co_entry_s6
gold-nomatch unit.u_write_record.le_co_entry_s7

# The shown outputs, their flags and the registers that take the planted
# value are proved in one partition, so that no flag there is a free cut point.
# le_class_s4 and le_class_s5 go in as well. Cut free, le_class_s5 could be
# SCRUB_NODE in the first cycle after reset, the only cycle in which
# le_next_s5 holds the planted value, and le_res_last would then differ. The
# pipeline holds SCRUB_START from reset in that cycle.
[collect *]
group le_walk_unlink le_walk_next
group le_walk_unlink le_st_co_we
group le_walk_unlink le_st_co_entry
group le_walk_unlink unit.u_stage_regs.le_entry_s5
group le_walk_unlink unit.u_stage_regs.le_source_entry_s5
group le_walk_unlink unit.u_stage_regs.le_code_s4
group le_walk_unlink unit.u_stage_regs.le_code_s5
group le_walk_unlink unit.u_stage_regs.le_class_s4
group le_walk_unlink unit.u_stage_regs.le_class_s5
group le_walk_unlink unit.le_valid_s4
group le_walk_unlink unit.le_valid_s5
group le_walk_unlink unit.u_write_record.le_co_we_s6
group le_walk_unlink unit.u_write_record.le_co_we_s7
group le_walk_unlink unit.u_write_record.le_st_entry_s6
group le_walk_unlink le_res_valid
group le_walk_unlink le_res_head

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 6
engine smtbmc yices
