# mg_sweeper timing constraints, 600 MHz

# ASAP7 libraries count time in picoseconds.
set clk_period 1667
set clk_io_pct 0.3

create_clock -name clk -period $clk_period [get_ports clk]

# IO budget
# Every port is registered on the other side by logic of the same clock, so
# we give that logic 30 % of the period and keep 70 % for our own paths.
set io_delay [expr {$clk_period * $clk_io_pct}]
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]

# rst_n is asynchronous and only clears the two flops of mg_reset_sync, which
# release the internal reset two edges later, so it has no timing to meet.
set_false_path -from [get_ports rst_n]
