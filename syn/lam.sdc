# CLOCK
# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3000

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# The logic outside the block gets 40% of the period on each side. It sits
# behind a tree like this block's own on the same chip clock, so the delays
# count from the clock's arrival at one RAM macro's clock pin, which follows
# the tree at every corner. Counted from the bare clock pin, every input was
# padded for hold by the depth of the tree, and a virtual clock with a fixed
# latency fits one corner only. Before the tree the clock is ideal with no
# latency, and the delays count from the clock edge, as they also do where the
# block has no macro.
set io_delay_max [expr {0.4 * $clock_period}]
set io_delay_min 50
set data_inputs [all_inputs -no_clocks]

set io_reference {}
foreach pin [all_registers -clock_pins] {
  if {[string match fake* [get_property [get_property $pin instance] ref_name]]} {
    set io_reference [list -reference_pin $pin]
    break
  }
}

set_input_delay -max $io_delay_max -clock clk {*}$io_reference $data_inputs
set_input_delay -min $io_delay_min -clock clk {*}$io_reference $data_inputs
set_output_delay -max $io_delay_max -clock clk {*}$io_reference [all_outputs]
set_output_delay -min $io_delay_min -clock clk {*}$io_reference [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
