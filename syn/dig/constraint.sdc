# 250 MHz in ASAP7 picoseconds, which is also the ADC sample rate
set clk_period 4000
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# Ports are registered on both sides of the block boundary, by flops at the end of a clock tree
# like this block's own, so the port delays refer to the clock as it reaches one of its flops.
set clock_reference [lindex [all_registers -clock_pins] 0]
set io_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set io_options [list -clock core_clock -reference_pin $clock_reference]
set_input_delay -max [expr {$clk_period * 0.30}] {*}$io_options $io_inputs
set_input_delay -min [expr {$clk_period * 0.05}] {*}$io_options $io_inputs
set_output_delay -max [expr {$clk_period * 0.30}] {*}$io_options [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] {*}$io_options [all_outputs]

# The block's rst_ni reaches only the reset synchronizer, whose first stage may go metastable,
# so its paths are cut. A unit laid out alone has no synchronizer, and its rst_ni stands for the
# synchronized reset, so it is timed like any other input.
if {[llength [get_cells -quiet -hierarchical *rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
