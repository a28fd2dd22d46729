# Timing reports shared by sta.tcl and buffered.tcl

set reports $::env(MG_REPORTS)
file mkdir $reports

# Recovery and removal stay off for the setup figures, so that WNS and TNS
# mean setup alone in every view. The caller sets reset_release to time them
# afterwards.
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

# reset release
# Every asynchronous pin that is not tied off must be reached from the
# synchronizer's output flop. The synchronizer's own two flops are left out,
# because rst_n clears them through a false path.
set failures {}
if {$reset_release} {
  set reset_sync [get_cells -quiet u_reset_sync.*]
  if {[llength $reset_sync] == 0} {
    error "no reset synchronizer (u_reset_sync) in the netlist"
  }
  set async_pins [all_registers -edge_triggered -async_pins]
  set reset_pins 0
  foreach pin $async_pins {
    set tied [expr {[sta::pin_sim_logic_value $pin] ne "X"}]
    if {!$tied && ![string match u_reset_sync.* [get_full_name $pin]]} {
      incr reset_pins
    }
  }

  set sta_recovery_removal_checks_enabled 1
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -from $reset_sync -path_group asynchronous -path_delay $delay \
      -group_path_count [llength $async_pins] -endpoint_path_count 1]
    set worst ""
    foreach path $paths {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    set reset_count($check) [llength $paths]
    set reset_wns($check) $worst
    if {[llength $paths] == 0 || [llength $paths] != $reset_pins} {
      lappend failures "$check is timed at [llength $paths] of $reset_pins reset pins"
    }
  }

  report_checks -path_delay max -from $reset_sync -path_group asynchronous \
    -fields {fanout capacitance slew} -digits 1 > $reports/reset_paths.rpt
  report_checks -path_delay min -from $reset_sync -path_group asynchronous \
    -fields {fanout capacitance slew} -digits 1 >> $reports/reset_paths.rpt
}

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
if {$reset_release} {
  foreach check {recovery removal} {
    if {$reset_count($check) > 0} {
      puts $summary [format "%-24s %.1f" "$check WNS (ps)" $reset_wns($check)]
    } else {
      puts $summary [format "%-24s %s" "$check WNS (ps)" "no paths"]
    }
  }
  puts $summary [format "%-24s %d of %d" "reset endpoints" $reset_count(recovery) $reset_pins]
} else {
  puts $summary [format "%-24s %s" "reset release" "not timed in this view"]
}
close $summary

set file [open $reports/summary.txt]
puts [read $file]
close $file
puts "reports in $reports"

# gates
# Removal does not gate, like hold, because after clock tree synthesis it is
# decided by the clock skew that ideal clocks leave out.
if {$::env(MG_TIMING_GATE) && $wns < 0} {
  lappend failures "WNS [format %.1f $wns] ps"
}
if {$::env(MG_TIMING_GATE) && $reset_release && $reset_count(recovery) > 0 && $reset_wns(recovery) < 0} {
  lappend failures "recovery WNS [format %.1f $reset_wns(recovery)] ps"
}
if {[llength $failures] > 0} {
  error "timing fails at the slow corner ($view): [join $failures {, }]"
}
