# Layout table of the units in MG_UNITS, in tclsh, timed in openroad

proc need_file {path} {
  if {![file readable $path]} {
    error "missing $path"
  }
  return $path
}

# Timing of one corner, when openroad runs this script
if {[info commands ord::get_db_block] ne ""} {
  foreach file $::env(MG_LIB_FILES) {
    read_liberty $file
  }
  read_db $::env(MG_RESULTS)/6_final.odb
  read_sdc $::env(MG_RESULTS)/1_2_yosys.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(MG_RESULTS)/6_final.spef

  # OpenSTA leaves recovery and removal out unless told. We time them
  # wherever the SDC leaves a path to an asynchronous pin.
  set ::sta_recovery_removal_checks_enabled 1

  # Macros and cells without signal pins (taps, fillers, decaps) are left out.
  set block [ord::get_db_block]
  set cells 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master getType] ne "BLOCK"} {
      foreach mterm [$master getMTerms] {
        if {[$mterm getSigType] ni {POWER GROUND}} {
          incr cells
          break
        }
      }
    }
  }
  puts "pnr: cells $cells"

  # Signal nets of two or more pins
  set nets 0
  set routed 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}
        || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] ne "NULL"} {
      incr routed
    }
  }
  puts "pnr: nets $routed $nets"

  # Ports without external delay, registers without a clock
  foreach problem [sta::check_timing_cmd 1 1 0 1 0 0 0] {
    puts "pnr: problem [lindex $problem 0]"
  }

  # OpenSTA gives a slack of 1e30 when nothing is timed.
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack_cmd $delay]
    if {$slack > 1e29} {
      error "no $check paths"
    }
    puts "pnr: $check [sta::format_time $slack 3] [sta::endpoint_violation_count $delay]"
  }
  exit 0
}

set corners {WC BC}
set failures {}

proc fail {unit message} {
  lappend ::failures "mg_$unit: $message"
}

proc grouped {number} {
  regsub -all {\d(?=(\d{3})+$)} $number {&,} number
  return $number
}

proc flow_vars {unit names} {
  set output [exec {*}$::env(MG_ORFS) PNR_UNIT=$unit \
    {*}[lmap name $names {string cat print- $name}] 2>@1]
  foreach name $names {
    if {![regexp -line "^$name: ?(.*)\$" $output -> value]} {
      error "the flow prints no $name"
    }
    dict set vars $name [string trim $value]
  }
  return $vars
}

# Violations in the detailed router's DRC report, checked against the last
# count in its log
proc drc_count {report log} {
  set types 0
  set boxes 0
  set channel [open [need_file $report]]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^\s*violation type:} $line]} {
      incr types
    } elseif {[regexp {^\s*bbox = \(.*\) - \(.*\) on Layer \S+\s*$} $line]} {
      incr boxes
    } elseif {![regexp {^\s*((srcs|comment):.*)?$} $line]} {
      error "cannot parse $report: $line"
    }
  }
  close $channel
  if {$types != $boxes} {
    error "$report has $types violation types and $boxes boxes"
  }

  set channel [open [need_file $log]]
  set counts [regexp -all -inline -line {Number of violations = (\d+)\.?\s*$} [read $channel]]
  close $channel
  if {$counts eq ""} {
    error "$log has no violation count"
  }
  if {[lindex $counts end] != $types} {
    error "$report lists $types violations, $log [lindex $counts end]"
  }
  return $types
}

# One openroad run of this script at one corner. Every line that starts with
# pnr: must parse.
proc time_corner {unit corner results libraries} {
  set log $::env(MG_REPORT_DIR)/$unit/$corner.log
  file mkdir [file dirname $log]
  set status [catch {
    exec env MG_RESULTS=$results MG_LIB_FILES=$libraries \
      $::env(MG_OPENROAD) -no_splash -exit [info script] >$log 2>@1
  }]

  set channel [open $log]
  set lines [split [read $channel] "\n"]
  close $channel
  set figures {}
  foreach line $lines {
    if {[regexp {^pnr: problem (.*)$} $line -> text]} {
      fail $unit "$corner: $text"
    } elseif {[regexp {^pnr: (cells) (\d+)$} $line -> key value]
              || [regexp {^pnr: (nets) (\d+ \d+)$} $line -> key value]
              || [regexp {^pnr: (setup|hold) (-?\d+\.\d+ \d+)$} $line -> key value]} {
      dict set figures $key $value
    } elseif {[string match pnr:* $line]} {
      fail $unit "$corner: cannot parse $line"
    }
  }
  if {$status} {
    set reason [lsearch -inline -regexp $lines {^(\[ERROR |Error: )}]
    if {$reason eq ""} {
      set reason "openroad failed"
    }
    error "$corner: $reason, see $log"
  }
  foreach key {cells nets setup hold} {
    if {![dict exists $figures $key]} {
      error "$corner: no $key figure in $log"
    }
  }
  return $figures
}

set header {Unit Size Tree SDC Cells {Nets routed} DRC {Setup WC / BC} {Hold WC / BC} Result}
puts "| [join $header { | }] |"
puts "|[string repeat ---| [llength $header]]"

set git [list git -C [file dirname [info script]]]
foreach unit $::env(MG_UNITS) {
  set row [dict create Unit mg_$unit]
  set slacks {setup {} hold {}}
  set failed [llength $failures]
  if {[catch {
    set vars [flow_vars $unit [list RESULTS_DIR REPORTS_DIR LOG_DIR CORNERS \
      MG_REDUCED_$unit {*}[lmap corner $corners {string cat $corner _LIB_FILES}]]]
    dict with vars {}
    if {$CORNERS ne $corners} {
      error "the flow has the corners $CORNERS, the table $corners"
    }
    set reduced [dict get $vars MG_REDUCED_$unit]
    if {$reduced eq ""} {
      dict set row Size full
    } else {
      dict set row Size [join [lmap {name value} $reduced {string cat $name = $value}] ", "]
    }

    # The run must be on a clean tree whose SDC is the one synthesis copied.
    set channel [open [need_file $LOG_DIR/tree.txt]]
    set tree [string trim [read $channel]]
    close $channel
    dict set row Tree $tree
    if {[string match *-dirty $tree]} {
      error "run on a dirty tree"
    }
    if {[catch {exec {*}$git rev-parse --verify --quiet $tree:syn/constraints.sdc} sdc]} {
      error "no syn/constraints.sdc at $tree in this repository"
    }
    if {[exec {*}$git hash-object [need_file $RESULTS_DIR/1_2_yosys.sdc]] ne $sdc} {
      error "1_2_yosys.sdc is not syn/constraints.sdc of $tree"
    }
    dict set row SDC [exec {*}$git rev-parse --short $sdc]

    need_file $RESULTS_DIR/6_final.odb
    need_file $RESULTS_DIR/6_final.spef
    set drc [drc_count $REPORTS_DIR/5_route_drc.rpt $LOG_DIR/5_2_route.log]
    dict set row DRC [grouped $drc]
    if {$drc != 0} {
      fail $unit "$drc DRC violations"
    }

    foreach corner $corners {
      set figures [time_corner $unit $corner $RESULTS_DIR [dict get $vars ${corner}_LIB_FILES]]
      foreach check {setup hold} {
        lassign [dict get $figures $check] slack count
        dict lappend slacks $check [format %+.1f $slack]
        if {$slack < 0 || $count > 0} {
          fail $unit "$corner $check $slack ps at [grouped $count] endpoints"
        }
      }
    }
    lassign [dict get $figures nets] routed nets
    dict set row Cells [grouped [dict get $figures cells]]
    dict set row {Nets routed} "[grouped $routed] of [grouped $nets]"
    if {$routed != $nets} {
      fail $unit "[grouped [expr {$nets - $routed}]] nets unrouted"
    }
    dict set row {Setup WC / BC} [join [dict get $slacks setup] " / "]
    dict set row {Hold WC / BC} [join [dict get $slacks hold] " / "]
  } message]} {
    fail $unit $message
  }
  dict set row Result [expr {[llength $failures] > $failed ? "fail" : "pass"}]

  # Not through expr, which would read a tree such as 128e693 as a number
  set texts [lmap column $header {
    if {[dict exists $row $column]} {dict get $row $column} else {string cat -}
  }]
  puts "| [join $texts { | }] |"
}

foreach failure $failures {
  puts "pnr: FAIL $failure"
}
if {$failures ne ""} {
  exit 1
}
puts "pnr: pass"
