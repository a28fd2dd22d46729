# Timing of the placed block between its units, in tclsh, timed in openroad

# One corner, when openroad runs this script
if {[info commands ord::get_db_block] ne ""} {
  foreach file $::env(MG_LIB_FILES) {
    read_liberty $file
  }
  read_db $::env(MG_ODB)
  read_sdc $::env(MG_SDC)
  source $::env(MG_SET_RC)
  if {$::env(MG_CLOCKS) eq "propagated"} {
    set_propagated_clock [all_clocks]
  }
  estimate_parasitics -placement
  set ::sta_recovery_removal_checks_enabled 1
  group_path -name input -from [all_inputs -no_clocks]
  group_path -name output -to [all_outputs]
  set endpoints [expr {[sta::endpoint_count] + 1}]

  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack_cmd $delay]
    if {$slack > 1e29} {
      error "no $check paths"
    }
    puts "pnr-block: [list worst $check [sta::format_time $slack 1] [sta::endpoint_violation_count $delay]]"
    foreach group [sta::path_group_names] {
      if {$group eq "unconstrained"} {
        continue
      }
      set ends [find_timing_paths -path_group [list $group] -path_delay $delay \
        -group_path_count $endpoints -endpoint_path_count 1 -sort_by_slack]
      if {$ends ne ""} {
        set violations 0
        foreach end $ends {
          if {[get_property $end slack] < 0} {
            incr violations
          }
        }
        puts "pnr-block: [list group $group $check \
          [format %.1f [get_property [lindex $ends 0] slack]] $violations]"
      }
    }
  }

  # A register belongs to the unit that its name starts with. Yosys leaves a
  # few registers with a bare number for a name, and these go to unnamed.
  proc unit_of {name} {
    if {[regexp {^([^./]+)\.} $name -> unit]} {
      return $unit
    }
    return unnamed
  }
  set sources {}
  foreach cell [all_registers -cells] {
    dict lappend sources [unit_of [get_full_name $cell]] $cell
  }
  if {[dict size $sources] < 2} {
    error "fewer than two units in [current_design]"
  }
  puts "pnr-block: [list units [dict keys $sources]]"
  dict set sources inputs [all_inputs -no_clocks]

  # Every endpoint's worst path from each unit in turn, so a pair that
  # violates is seen even where the endpoint's worst path is its own unit's.
  set check $::env(MG_PAIR_CHECK)
  set delay [dict get {setup max hold min} $check]
  set worst {}
  dict for {from cells} $sources {
    set slacks {}
    set violations {}
    foreach end [find_timing_paths -from $cells -path_delay $delay \
                   -group_path_count $endpoints -endpoint_path_count 1 -sort_by_slack] {
      set pin [get_property $end endpoint]
      set to [expr {[$pin is_top_level_port] ? "outputs" : [unit_of [get_full_name $pin]]}]
      if {$to eq $from} {
        continue
      }

      set slack [get_property $end slack]
      if {![dict exists $slacks $to] || $slack < [dict get $slacks $to]} {
        dict set slacks $to $slack
      }
      dict incr violations $to [expr {$slack < 0}]
      if {$from ne "inputs" && $to ne "outputs"} {
        lappend worst [list $slack [[get_property $end startpoint] instance] $pin]
      }
    }
    dict for {to slack} $slacks {
      puts "pnr-block: [list pair $from $to $check [format %.1f $slack] [dict get $violations $to]]"
    }
    set worst [lrange [lsort -real -index 0 $worst] 0 9]
  }

  # The ten worst paths between units again, each from its own startpoint
  set report $::env(MG_PATHS)
  file delete $report
  foreach path $worst {
    lassign $path slack start pin
    report_checks -from $start -to $pin -path_delay $delay -format full_clock_expanded \
      -fields {fanout capacitance slew} -digits 1 >> $report
  }
  exit 0
}

set corners {WC BC}
set pair_checks {WC setup BC hold}
set failures {}
set dir $::env(MG_REPORT_DIR)
file mkdir $dir

proc fail {message} {
  lappend ::failures $message
}

proc figure {figures key} {
  if {[dict exists $figures {*}$key]} {
    return [format "%+.1f (%d)" {*}[dict get $figures {*}$key]]
  }
  return -
}

proc table {header rows} {
  set lines [list "| [join $header { | }] |" "|[string repeat ---| [llength $header]]"]
  foreach row $rows {
    lappend lines "| [join $row { | }] |"
  }
  return [join $lines "\n"]
}

# The step's database and SDC, with propagated clocks once the tree is built
set results $::env(MG_RESULTS)
if {$::env(MG_STEP) eq "cts" && [file exists $results/4_cts.odb]} {
  set stage 4_cts
  set clocks propagated
} elseif {$::env(MG_STEP) in {place cts}} {
  set stage 3_place
  set clocks ideal
} else {
  puts "pnr-block: FAIL the step is $::env(MG_STEP), not place or cts"
  exit 1
}
puts "pnr-block: $stage.odb with $clocks clocks in $results"
foreach file [list $results/$stage.odb $results/$stage.sdc $::env(MG_SET_RC)] {
  if {![file readable $file]} {
    fail "missing $file"
  }
}
if {[file readable $::env(MG_LOGS)/tree.txt]} {
  set channel [open $::env(MG_LOGS)/tree.txt]
  puts "pnr-block: run on tree [string trim [read $channel]]"
  close $channel
}

# One openroad run per corner, whose pnr-block lines must all parse
proc parse {corner text} {
  if {![string is list $text]} {
    return 0
  }
  set fields [lassign $text kind]
  set figures [lrange $fields end-1 end]
  if {$kind eq "units" && [llength $fields] == 1} {
    dict set ::figures units $corner [lindex $fields 0]
    return 1
  }
  if {![regexp {^-?\d+\.\d \d+$} $figures]} {
    return 0
  }
  switch -- $kind/[llength $fields] {
    worst/3 {
      dict set ::figures $corner [lindex $fields 0] $figures
    }
    group/4 {
      dict set ::figures groups [lindex $fields 0] $corner [lindex $fields 1] $figures
    }
    pair/5 {
      dict set ::figures pairs [lrange $fields 0 1] [lindex $fields 2] $figures
    }
    default {
      return 0
    }
  }
  return 1
}

set figures {}
foreach corner [expr {$failures eq "" ? $corners : ""}] {
  set libraries $::env(MG_${corner}_LIB_FILES)
  if {$libraries eq ""} {
    fail "$corner: no liberty files"
    continue
  }
  set check [dict get $pair_checks $corner]
  set log $dir/$corner.log
  file delete $log $dir/$corner.time $dir/paths_${check}_$corner.rpt
  set status [catch {
    exec env MG_LIB_FILES=$libraries MG_ODB=$results/$stage.odb MG_SDC=$results/$stage.sdc \
      MG_SET_RC=$::env(MG_SET_RC) MG_CLOCKS=$clocks MG_PAIR_CHECK=$check \
      MG_PATHS=$dir/paths_${check}_$corner.rpt /usr/bin/time -v -o $dir/$corner.time \
      $::env(MG_OPENROAD) -threads 2 -no_splash -exit [info script] >$log 2>@1
  }]

  set channel [open $log]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    if {[regexp {^pnr-block: (.*)$} $line -> text] && ![parse $corner $text]} {
      fail "$corner: cannot parse $line"
    }
  }
  if {$status} {
    set reason [lsearch -inline -regexp $lines {^(\[ERROR |Error: )}]
    fail "$corner: [expr {$reason eq "" ? "openroad failed" : $reason}], see $log"
  } elseif {![dict exists $figures $corner setup] || ![dict exists $figures $corner hold]} {
    fail "$corner: no worst slack in $log"
  }

  set usage {}
  if {[file readable $dir/$corner.time]} {
    set channel [open $dir/$corner.time]
    set usage [read $channel]
    close $channel
  }
  if {[regexp -line {Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)} $usage -> wall]
      && [regexp -line {Maximum resident set size \(kbytes\): (\d+)} $usage -> peak]} {
    puts "pnr-block: $corner took $wall, peak [expr {$peak / 1024}] MB"
  }
}

# Worst slack overall and by path group
set rows {}
foreach corner $corners {
  lappend rows [list $corner [figure $figures [list $corner setup]] [figure $figures [list $corner hold]]]
  foreach check {setup hold} {
    if {[dict exists $figures $corner $check]} {
      lassign [dict get $figures $corner $check] slack count
      if {$slack < 0 || $count > 0} {
        fail "$corner $check $slack ps, $count violating [expr {$count == 1 ? "endpoint" : "endpoints"}]"
      }
    }
  }
}
set tables [list "Worst slack in ps of $stage.odb with $clocks clocks, violating endpoints in brackets" \
  [table {Corner Setup Hold} $rows]]

set rows {}
if {[dict exists $figures groups]} {
  dict for {group by_corner} [dict get $figures groups] {
    lappend rows [list $group {*}[lmap key {{WC setup} {WC hold} {BC setup} {BC hold}} {
      figure $by_corner $key
    }]]
  }
}
lappend tables [table {{Path group} {Setup WC} {Hold WC} {Setup BC} {Hold BC}} $rows]

# Pairs of units, setup at WC and hold at BC
if {[dict exists $figures units] && [llength [lsort -unique [dict values [dict get $figures units]]]] > 1} {
  fail "the corners find different units: [dict get $figures units]"
}
set rows {}
set loaded [expr {$failures eq ""}]
if {[dict exists $figures pairs]} {
  foreach pair [lsort [dict keys [dict get $figures pairs]]] {
    set checks [dict get $figures pairs $pair]
    foreach check {setup hold} {
      if {$loaded && ![dict exists $checks $check]} {
        fail "[join $pair { to }] has no $check paths"
      }
    }
    lappend rows [list {*}$pair [figure $checks setup] [figure $checks hold]]
  }
} elseif {$loaded} {
  fail "no paths between units"
}
lappend tables [table {From To {Setup WC} {Hold BC}} $rows]

set channel [open $dir/tables.md w]
puts $channel [join $tables "\n\n"]
close $channel
puts [join $tables "\n\n"]

foreach failure $failures {
  puts "pnr-block: FAIL $failure"
}
if {$failures ne ""} {
  exit 1
}
puts "pnr-block: pass"
