# Elaboration check: reads the whole design and fails on any latch,
# combinational loop, undriven or multiply driven net.

set config $::env(ELAB_CONFIG)
set files [split [string trim [read [open $::env(ELAB_FILES)]]] "\n"]
set libs {}
if {[info exists ::env(ELAB_LIBS)] && $::env(ELAB_LIBS) ne ""} {
  set libs [split [string trim [read [open $::env(ELAB_LIBS)]]] "\n"]
}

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

yosys read_verilog -sv -Irtl/include {*}$files
if {[llength $libs] > 0} {
  yosys read_verilog -lib {*}$libs
}
yosys hierarchy -check -top mg_sweeper {*}$params
yosys proc
yosys flatten
yosys opt_clean

# Latches of any kind are unintended in this design
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}

# Undriven, multiply driven and loops
yosys check -assert
puts "elab $config: clean"
