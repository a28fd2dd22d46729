# Slow-corner timing of the synthesized mg_sweeper netlist as it stands

file mkdir $::env(MG_REPORTS)
log_begin $::env(MG_REPORTS)/sta.log

# The standard cells are read first, so their picoseconds become the unit of
# every command here and in the SDC. The macro libraries are in nanoseconds.
# Message 1212 is the platform's known warning about timing groups on output
# pins, which the flow silences too.
set libs $::env(MG_LIB_FILES)
if {[llength $libs] == 0} {
  error "no liberty files given"
}
suppress_msg 1212
foreach lib $libs {
  read_liberty $lib
}

read_verilog $::env(MG_NETLIST)
link_design mg_sweeper
read_sdc $::env(MG_SDC)

# Recovery and removal stay off here. The internal reset is still one
# unbuffered net to every reset flop, and its slew alone would decide them.
set view "synthesized netlist"
set reset_release 0
source [file join [file dirname [info script]] report.tcl]
