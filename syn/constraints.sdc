# mg_sweeper and its layout units, 600 MHz

# ASAP7 libraries count time in picoseconds.
set clk_period 1667
set clk_io_pct 0.3

create_clock -name clk -period $clk_period [get_ports clk]

# IO budget
# Every port of the block is registered on the other side by logic of the same
# clock, so we give that logic 30 % of the period and keep 70 % for our own
# paths. A layout unit gets the same budget at its own ports, although many of
# them meet logic of the next unit rather than a flop. Those paths are timed
# whole by the synthesis of mg_sweeper.
set io_delay [expr {$clk_period * $clk_io_pct}]
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]

# In the block, rst_n only clears the two flops of mg_reset_sync, which release
# the internal reset two edges later, so it has no timing to meet. In a unit,
# rst_n is that internal reset. Its release time depends on the reset tree of
# the whole block, which a unit does not have, so it is not timed there either.
set_false_path -from [get_ports rst_n]
