# CLOCK
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3000

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# The logic outside the block gets 40% of the period on each side.
set io_delay_max [expr {0.4 * $clock_period}]
set io_delay_min 50
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_delay_max -clock clk $data_inputs
set_input_delay -min $io_delay_min -clock clk $data_inputs
set_output_delay -max $io_delay_max -clock clk [all_outputs]
set_output_delay -min $io_delay_min -clock clk [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
