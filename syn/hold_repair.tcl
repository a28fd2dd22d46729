# Timing repair with a higher buffer limit, sourced before CTS and global routing
#
# Every unit input may arrive at the clock edge (syn/constraints.sdc), while
# the unit's own flops see the clock 100 to 200 ps later after clock tree
# synthesis. Hold repair then buffers every input that meets a flop straight,
# which takes more buffers than the flow's default of 20 % of the instances in
# a small unit such as mg_audit, and repair_timing stops with RSZ-0060.
if { [info procs mg_flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper mg_flow_repair_timing_helper
  proc repair_timing_helper { args } {
    mg_flow_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
