# Layout sign-off figures of a finished ORFS run, in openroad

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "$name is not set"
  }
  return $::env($name)
}

proc need_file {path} {
  if {![file readable $path]} {
    error "missing $path"
  }
  return $path
}

set failures 0

proc result {label figure ok} {
  puts [format "pnr: %-20s %-56s %s" $label $figure [expr {$ok ? "pass" : "FAIL"}]]
  if {!$ok} {
    incr ::failures
  }
}

# Detailed router DRC
# Every violation in the report has a type line, a source line and one box.
proc drc_count {report} {
  set count 0
  set expect type
  set channel [open [need_file $report]]
  while {[gets $channel line] >= 0} {
    if {[string trim $line] eq ""} {
      continue
    }
    if {[regexp {^\s*violation type:} $line]} {
      if {$expect ne "type"} {
        error "$report: violation without a box before: $line"
      }
      incr count
      set expect box
    } elseif {[regexp {^\s*(srcs|comment):} $line]} {
      if {$expect ne "box"} {
        error "$report: unexpected line: $line"
      }
    } elseif {[regexp {^\s*bbox = \(.*\) - \(.*\) on Layer \S+\s*$} $line]} {
      if {$expect ne "box"} {
        error "$report: box without a violation type: $line"
      }
      set expect type
    } else {
      error "$report: cannot parse: $line"
    }
  }
  close $channel
  if {$expect ne "type"} {
    error "$report: last violation has no box"
  }
  return $count
}

# The last count the router printed, to cross-check the report
proc route_log_count {log} {
  set count ""
  set channel [open [need_file $log]]
  while {[gets $channel line] >= 0} {
    regexp {Number of violations = (\d+)\.?\s*$} $line -> count
  }
  close $channel
  if {$count eq ""} {
    error "$log: no violation count from the detailed router"
  }
  return $count
}

proc check_route {} {
  set block [ord::get_db_block]
  set nets 0
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  if {$nets == 0} {
    error "no signal nets in the design"
  }
  result "routing" "$unrouted of $nets nets unrouted" [expr {$unrouted == 0}]

  set drc [drc_count [need MG_REPORTS]/5_route_drc.rpt]
  set logged [route_log_count [need MG_LOGS]/5_2_route.log]
  if {$drc != $logged} {
    error "5_route_drc.rpt lists $drc violations, the router log $logged"
  }
  result "router DRC" "$drc violations" [expr {$drc == 0}]
}

# Timing at one corner
proc slack_figures {paths} {
  set worst ""
  set total 0.0
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
    }
  }
  return [list $worst $total [llength $paths]]
}

proc check_timing_at {corner} {
  foreach file [need MG_LIB_FILES] {
    read_liberty [need_file $file]
  }
  read_sdc [need_file [need MG_SDC]]
  set_propagated_clock [all_clocks]
  read_spef [need_file [need MG_RESULTS]/6_final.spef]

  # OpenSTA leaves recovery and removal off unless told, and after CTS the
  # reset net is buffered, so we time them.
  set ::sta_recovery_removal_checks_enabled 1

  set clocks [all_clocks]
  if {[llength $clocks] == 0} {
    error "no clock defined by [need MG_SDC]"
  }
  foreach clock $clocks {
    set period [get_property $clock period]
    puts [format "pnr: %s clock %s period %.0f ps (%.0f MHz)" $corner \
      [get_property $clock name] $period [expr {1e6 / $period}]]
  }

  # Every port must carry an external delay and every register a clock.
  set problems [sta::check_timing_cmd 1 1 0 1 0 0 0]
  foreach problem $problems {
    puts "pnr: $corner [lindex $problem 0]"
  }
  result "$corner constraints" "[llength $problems] problems" [expr {[llength $problems] == 0}]

  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -group_path_count 1000000 -endpoint_path_count 1]
    lassign [slack_figures $paths] worst total count
    if {$count == 0} {
      error "no $check paths at $corner"
    }
    result "$corner $check" [format "WNS %.1f ps TNS %.1f ps, %d endpoints" $worst $total $count] \
      [expr {$worst >= 0}]
  }

  set async_pins [all_registers -async_pins]
  if {[llength $async_pins] == 0} {
    puts "pnr: $corner no asynchronous register pins, so no recovery or removal checks"
    return
  }
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -to $async_pins -path_delay $delay \
      -group_path_count 1000000 -endpoint_path_count 1]
    lassign [slack_figures $paths] worst total count
    if {$count == 0} {
      error "no $check checks at $corner on [llength $async_pins] asynchronous pins"
    }
    result "$corner $check" [format "WNS %.1f ps TNS %.1f ps, %d endpoints" $worst $total $count] \
      [expr {$worst >= 0}]
  }
}

# MG_CORNER picks timing at that corner, otherwise routing and DRC
if {[catch {
  read_db [need_file [need MG_RESULTS]/6_final.odb]
  if {[info exists ::env(MG_CORNER)] && $::env(MG_CORNER) ne ""} {
    check_timing_at $::env(MG_CORNER)
  } else {
    check_route
  }
} message]} {
  puts "pnr: FAIL $message"
  exit 1
}
exit [expr {$failures > 0}]
