# Figures of one finished ORFS run, in openroad, for syn/pnr_table.tcl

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

# Cells, macros, routing and DRC
# A cell without signal pins (tap, filler, decap) is not counted.
proc report_route {} {
  set block [ord::get_db_block]
  set cells 0
  set macros 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master getType] eq "BLOCK"} {
      incr macros
      continue
    }
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] ni {POWER GROUND}} {
        incr cells
        break
      }
    }
  }
  puts "pnr: cells $cells"
  puts "pnr: macros $macros"

  set nets 0
  set routed 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] ne "NULL"} {
      incr routed
    }
  }
  if {$nets == 0} {
    error "no signal nets in the design"
  }
  puts "pnr: nets $routed $nets"

  set drc [drc_count [need MG_REPORTS]/5_route_drc.rpt]
  set logged [route_log_count [need MG_LOGS]/5_2_route.log]
  if {$drc != $logged} {
    error "5_route_drc.rpt lists $drc violations, the router log $logged"
  }
  puts "pnr: drc $drc"
}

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

# Timing at one corner
proc report_corner {} {
  foreach file [need MG_LIB_FILES] {
    read_liberty [need_file $file]
  }
  read_sdc [need_file [need MG_SDC]]
  set_propagated_clock [all_clocks]
  read_spef [need_file [need MG_RESULTS]/6_final.spef]

  # OpenSTA leaves recovery and removal off unless told. After CTS the reset
  # net is buffered, so we time them wherever the SDC leaves a path to them.
  set ::sta_recovery_removal_checks_enabled 1

  set clocks [all_clocks]
  if {[llength $clocks] == 0} {
    error "no clock defined by [need MG_SDC]"
  }
  foreach clock $clocks {
    puts "pnr: clock [get_property $clock name] [get_property $clock period]"
  }

  # Every port must carry an external delay and every register a clock.
  set problems [sta::check_timing_cmd 1 1 0 1 0 0 0]
  foreach problem $problems {
    puts "pnr: problem [lindex $problem 0]"
  }
  puts "pnr: constraints [llength $problems]"

  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -group_path_count 1000000 -endpoint_path_count 1]
    lassign [slack_figures $paths] worst total count
    if {$count == 0} {
      error "no $check paths"
    }
    puts [format "pnr: %s %.1f %.1f %d" $check $worst $total $count]
  }

  # The SDC makes rst_n a false path, so a unit has no recovery paths. The
  # whole block has them from its reset synchronizer.
  set async_pins [all_registers -async_pins]
  set checked 0
  if {[llength $async_pins] > 0} {
    foreach {check delay} {recovery max removal min} {
      set paths [find_timing_paths -to $async_pins -path_delay $delay \
        -group_path_count 1000000 -endpoint_path_count 1]
      lassign [slack_figures $paths] worst total count
      if {$count > 0} {
        puts [format "pnr: %s %.1f %.1f %d" $check $worst $total $count]
        set checked $count
      }
    }
  }
  puts "pnr: async [llength $async_pins] $checked"
}

# MG_CORNER picks timing at that corner, otherwise routing and DRC
if {[catch {
  read_db [need_file [need MG_RESULTS]/6_final.odb]
  if {[info exists ::env(MG_CORNER)] && $::env(MG_CORNER) ne ""} {
    report_corner
  } else {
    report_route
  }
} message]} {
  puts "pnr: error $message"
  exit 1
}
exit 0
