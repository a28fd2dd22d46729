# Layout table of the units in MG_UNITS, in tclsh

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "$name is not set"
  }
  return $::env($name)
}

set failures {}

proc fail {unit message} {
  lappend ::failures "$unit: $message"
}

# Flow variables of one unit
proc flow_vars {unit names} {
  set output [exec -ignorestderr {*}[need MG_ORFS] PNR_UNIT=$unit \
    {*}[lmap name $names {string cat print- $name}]]
  set values [dict create]
  foreach line [split $output "\n"] {
    if {[regexp {^(\w+): ?(.*)$} $line -> name value]} {
      dict set values $name [string trim $value]
    }
  }
  foreach name $names {
    if {![dict exists $values $name] || [dict get $values $name] eq ""} {
      error "$unit: the flow has no $name"
    }
  }
  return $values
}

# One openroad run of syn/pnr_report.tcl and its figures. Every line that
# starts with pnr: must parse.
proc worker {unit step vars corner} {
  set log [need MG_REPORT_DIR]/$unit/$step.log
  file mkdir [file dirname $log]
  set ::env(MG_RESULTS) [dict get $vars RESULTS_DIR]
  set ::env(MG_REPORTS) [dict get $vars REPORTS_DIR]
  set ::env(MG_LOGS) [dict get $vars LOG_DIR]
  set ::env(MG_CORNER) $corner
  set ::env(MG_LIB_FILES) [expr {$corner eq "" ? "" : [dict get $vars ${corner}_LIB_FILES]}]
  set status [catch {
    exec -ignorestderr [need MG_OPENROAD] -no_splash -exit [need MG_WORKER] >$log 2>@1
  }]

  set figures [dict create]
  set channel [open $log]
  while {[gets $channel line] >= 0} {
    if {![string match "pnr:*" $line]} {
      continue
    }
    set words [lrange [split [string trim $line]] 1 end]
    set key [lindex $words 0]
    set values [lrange $words 1 end]
    set number {^-?[0-9]+(\.[0-9]+)?$}
    switch -- $key {
      error {
        fail $unit "$step: [join $values]"
      }
      problem {
        dict lappend figures problems [join $values]
      }
      clock {
        dict set figures clock $values
      }
      cells - macros - drc - constraints -
      nets - async -
      setup - hold - recovery - removal {
        set sizes {cells 1 macros 1 drc 1 constraints 1 nets 2 async 2 setup 3 hold 3 recovery 3 removal 3}
        if {[llength $values] != [dict get $sizes $key]
            || [llength [lsearch -all -inline -not -regexp $values $number]] > 0} {
          fail $unit "$step: cannot parse: $line"
        } else {
          dict set figures $key $values
        }
      }
      default {
        fail $unit "$step: cannot parse: $line"
      }
    }
  }
  close $channel
  if {$status} {
    fail $unit "$step: openroad failed, see $log"
    dict set figures failed 1
  }
  return $figures
}

# A figure missing from a failed run is not reported again.
proc need_figure {unit step figures key} {
  if {[dict exists $figures failed]} {
    return ""
  }
  if {![dict exists $figures $key]} {
    fail $unit "$step: no $key figure"
    return ""
  }
  return [dict get $figures $key]
}

proc slack {value} {
  if {$value eq ""} {
    return "-"
  }
  return [format "%+.1f" $value]
}

proc grouped {value} {
  if {$value eq ""} {
    return "-"
  }
  regsub -all {\d(?=(\d{3})+$)} $value {&,} value
  return $value
}

if {[catch {
  set units [need MG_UNITS]
  set corners [dict get [flow_vars [lindex $units 0] CORNERS] CORNERS]
  set rows {}
  foreach unit $units {
    set row [dict create unit $unit]
    set vars [flow_vars $unit [list RESULTS_DIR REPORTS_DIR LOG_DIR \
      {*}[lmap corner $corners {string cat $corner _LIB_FILES}]]]

    # tree of the run
    set tree_file [dict get $vars LOG_DIR]/tree.txt
    if {![file readable $tree_file] || ![file exists [dict get $vars RESULTS_DIR]/6_final.odb]} {
      fail $unit "not run to the end in [dict get $vars RESULTS_DIR]"
      lappend rows $row
      continue
    }
    set channel [open $tree_file]
    dict set row tree [string trim [read $channel]]
    close $channel

    set figures [worker $unit route $vars ""]
    foreach key {cells macros drc} {
      dict set row $key [need_figure $unit route $figures $key]
    }
    set nets [need_figure $unit route $figures nets]
    if {$nets ne ""} {
      lassign $nets routed total
      dict set row nets "[grouped $routed]/[grouped $total]"
      if {$routed != $total} {
        fail $unit "[expr {$total - $routed}] of $total nets unrouted"
      }
    }
    if {[dict get $row drc] ne "" && [dict get $row drc] != 0} {
      fail $unit "[dict get $row drc] router DRC violations"
    }

    foreach corner $corners {
      set figures [worker $unit $corner $vars $corner]
      foreach problem [expr {[dict exists $figures problems] ? [dict get $figures problems] : {}}] {
        fail $unit "$corner constraints: $problem"
      }
      set count [need_figure $unit $corner $figures constraints]
      if {$count ne "" && $count != 0} {
        fail $unit "$corner: $count constraint problems"
      }
      need_figure $unit $corner $figures clock
      need_figure $unit $corner $figures async
      foreach check {setup hold recovery removal} column {setup hold setup hold} {
        if {$check in {setup hold}} {
          set values [need_figure $unit $corner $figures $check]
        } elseif {[dict exists $figures $check]} {
          set values [dict get $figures $check]
        } else {
          continue
        }
        if {$values eq ""} {
          continue
        }
        lassign $values worst total count
        set key "$corner $column"
        if {![dict exists $row $key] || $worst < [dict get $row $key]} {
          dict set row $key $worst
        }
        if {$worst < 0} {
          fail $unit [format "%s %s WNS %.1f ps, TNS %.1f ps over %d endpoints" \
            $corner $check $worst $total $count]
        }
      }
    }
    lappend rows $row
  }

  # the table
  set columns {unit Unit cells Cells macros Macros nets "Routed nets" drc DRC}
  foreach corner $corners {
    lappend columns "$corner setup" "$corner setup" "$corner hold" "$corner hold"
  }
  lappend columns tree Tree
  set lines {}
  foreach row $rows {
    set texts {}
    foreach {key title} $columns {
      # Not through expr, which would read a tree such as 128e693 as a number
      set text ""
      if {[dict exists $row $key]} {
        set text [dict get $row $key]
      }
      if {[string match "* setup" $key] || [string match "* hold" $key]} {
        set text [slack $text]
      } elseif {$key in {cells macros drc}} {
        set text [grouped $text]
      } elseif {$text eq ""} {
        set text "-"
      }
      lappend texts $text
    }
    lappend lines $texts
  }
  set titles {}
  foreach {key title} $columns {
    lappend titles $title
  }
  set widths [lmap title $titles {string length $title}]
  foreach texts $lines {
    set widths [lmap width $widths text $texts {expr {max($width, [string length $text])}}]
  }
  puts [string trimright [join [lmap width $widths title $titles {format "%-*s" $width $title}] "  "]]
  puts [join [lmap width $widths {string repeat "-" $width}] "  "]
  foreach texts $lines {
    set line {}
    foreach width $widths text $texts {key title} $columns {
      lappend line [format [expr {$key in {unit tree} ? "%-*s" : "%*s"}] $width $text]
    }
    puts [string trimright [join $line "  "]]
  }
  puts "Slack in ps, setup and hold include recovery and removal where the SDC times them."
} message]} {
  fail all $message
}

foreach failure $failures {
  puts "pnr: FAIL $failure"
}
if {[llength $failures] > 0} {
  exit 1
}
puts "pnr: pass"
