# CLOCK
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3000

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays count from a virtual clock that arrives as the slice's own tree
# does, because the logic outside the block sits behind a like tree on the
# same chip clock. Timed against the bare clock pin, every input would be
# padded for hold by the depth of the tree. The early and late latency are
# the first and last arrival of the tree at the RAM macros and registers at
# the slow corner, as the clock tree step estimated them. Where the layout
# builds the tree, it sets them from that tree at each corner.
set tree_early 505
set tree_late 578

create_clock -name clk_ports -period $clock_period
set_clock_latency -source -early $tree_early [get_clocks clk_ports]
set_clock_latency -source -late $tree_late [get_clocks clk_ports]
set_clock_uncertainty -setup 100 [get_clocks clk_ports]
set_clock_uncertainty -hold 20 [get_clocks clk_ports]

# Ideal latency until the tree is built
set_clock_latency $tree_early [get_clocks clk]

# PORT DELAYS
# The logic outside the block gets 40% of the period on each side.
set io_delay_max [expr {0.4 * $clock_period}]
set io_delay_min 50
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_delay_max -clock clk_ports $data_inputs
set_input_delay -min $io_delay_min -clock clk_ports $data_inputs
set_output_delay -max $io_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $io_delay_min -clock clk_ports [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
