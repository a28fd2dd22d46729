# Miter of the module and its reset-value mutant, for k-induction from reset

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I gold/rtl/include gold/rtl/mg_regs.v gold/rtl/mg_errlog.v --top mg_regs
hierarchy -top mg_regs
proc
flatten
memory_map
opt_clean
expose -dff
rename mg_regs mg_regs_gold
design -stash gold
read_slang -I gate/rtl/include gate/rtl/mg_regs.v gate/rtl/mg_errlog.v --top mg_regs
hierarchy -top mg_regs
proc
flatten
memory_map
opt_clean
expose -dff
rename mg_regs mg_regs_gate
design -stash gate
design -copy-from gold -as mg_regs_gold mg_regs_gold
design -copy-from gate -as mg_regs_gate mg_regs_gate
read_verilog -formal mg_regs_reset_miter.v
prep -top mg_regs_miter

[files]
gold/rtl/include gold/rtl/include
gold/rtl/mg_regs.v gold/rtl/mg_regs.v
gold/rtl/mg_errlog.v gold/rtl/mg_errlog.v
gate/rtl/include gate/rtl/include
gate/rtl/mg_regs.v gate/rtl/mg_regs.v
gate/rtl/mg_errlog.v gate/rtl/mg_errlog.v
mg_regs_reset_miter.v
