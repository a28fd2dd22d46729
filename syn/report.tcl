# Timing reports shared by sta.tcl and buffered.tcl

set reports $::env(MG_REPORTS)
file mkdir $reports

# Recovery and removal checks wait for layout. Before placement the internal
# reset is one unbuffered net to every flop, and its delay means nothing yet.
set sta_recovery_removal_checks_enabled 0

# netlist contents
set cells 0
set area 0.0
set macros 0
set macro_kinds {}
set unmapped {}
foreach inst [get_cells *] {
  set lib_cell [get_lib_cells -quiet -of_objects $inst]
  if {$lib_cell eq ""} {
    lappend unmapped [get_full_name $inst]
    continue
  }
  incr cells
  set area [expr {$area + [get_property $lib_cell area]}]
  set name [get_name $lib_cell]
  if {[string match fakeregfile_* $name]} {
    incr macros
    dict incr macro_kinds $name
  }
}
if {[llength $unmapped] > 0} {
  error "[llength $unmapped] instances without a liberty cell, first [lindex $unmapped 0]"
}
set flops [expr {[llength [all_registers -edge_triggered -cells]] - $macros}]

# path groups, the rest stays in the clk group
group_path -name input -from [all_inputs -no_clocks]
group_path -name output -to [all_outputs]

check_setup -verbose > $reports/check_setup.rpt

# reports
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack -format end > $reports/worst_endpoints.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout capacitance slew} -digits 1 > $reports/worst_paths.rpt
foreach group {clk input output} {
  report_checks -path_delay max -path_group $group -group_path_count 100 \
    -endpoint_path_count 1 -format end > $reports/worst_$group.rpt
}
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -format end > $reports/hold_endpoints.rpt
report_check_types -violators -max_slew -max_capacitance -max_fanout > $reports/drv.rpt

set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
set violations [sta::endpoint_violation_count max]
set endpoints [sta::endpoint_count]

# summary
set summary [open $reports/summary.txt w]
puts $summary [format "%-24s %s" "view" $view]
puts $summary [format "%-24s %d" "cells" $cells]
puts $summary [format "%-24s %.1f" "area (um2)" $area]
puts $summary [format "%-24s %d" "flops" $flops]
puts $summary [format "%-24s %d" "macros" $macros]
dict for {name count} $macro_kinds {
  puts $summary [format "%-24s %d" "  $name" $count]
}
puts $summary [format "%-24s %.1f" "period (ps)" [get_property [get_clocks clk] period]]
puts $summary [format "%-24s %.1f" "WNS (ps)" $wns]
puts $summary [format "%-24s %.1f" "TNS (ps)" $tns]
puts $summary [format "%-24s %d of %d" "violating endpoints" $violations $endpoints]
close $summary

set file [open $reports/summary.txt]
puts [read $file]
close $file
puts "reports in $reports"

if {$::env(MG_TIMING_GATE) && $wns < 0} {
  error "timing fails at the slow corner ($view), WNS [format %.1f $wns] ps"
}
