# Elaboration check of the whole design in Yosys

set config $::env(ELAB_CONFIG)
set files [split [string trim [read [open $::env(ELAB_FILES)]]] "\n"]
set libs {}
if {[info exists ::env(ELAB_LIBS)] && $::env(ELAB_LIBS) ne ""} {
  set libs [split [string trim [read [open $::env(ELAB_LIBS)]]] "\n"]
}

# parameter sets
switch $config {
  full {
    set params {}
  }
  small {
    set params {-chparam NODE_AW 4 -chparam L0_BITS 2 -chparam L1_BITS 2 -chparam L2_BITS 2 -chparam L3_BITS 2 -chparam POOL_BITS 3 -chparam SESS_BITS 1 -chparam DATE_BITS 2 -chparam WIN_BITS 2}
  }
  layout {
    set params {-chparam NODE_AW 10}
  }
  default {
    error "unknown configuration $config"
  }
}

# elaboration
yosys read_verilog -sv -Irtl/include {*}$files
if {[llength $libs] > 0} {
  yosys read_verilog -lib {*}$libs
}
yosys hierarchy -check -top mg_sweeper {*}$params
yosys proc
yosys flatten
yosys opt_clean

# no latches
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}

# no undriven or multiply driven nets, no loops
yosys check -assert
puts "elab $config: clean"
