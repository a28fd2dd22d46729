# Slow-corner timing after pre-placement buffering, run by openroad

# Yosys leaves nets such as the macro address, data and mask lines with
# thousands of loads, which swamp every other path. We buffer them the way
# the floorplan step will, so the reports show the logic the RTL can fix.
set libs $::env(MG_LIB_FILES)
if {[llength $libs] == 0} {
  error "no liberty files given"
}
suppress_message STA 1212
foreach lib $libs {
  read_liberty $lib
}

read_db $::env(MG_ODB)
read_sdc $::env(MG_SDC)

foreach pattern $::env(MG_DONT_USE) {
  set_dont_use [get_lib_cells -quiet */$pattern]
}

repair_design -pre_placement

# The internal reset now has a buffer tree like any other high-fanout net,
# so its release is timed here and a recovery violation fails like setup.
set view "after repair_design"
set reset_release 1
source [file join [file dirname [info script]] report.tcl]
