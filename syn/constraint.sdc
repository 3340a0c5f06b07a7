# 425 MHz in ASAP7 picoseconds
set clk_period 2353
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# ports are registered on both sides of the block boundary
set io_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock $io_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $io_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [all_outputs]

# The block's rst_ni reaches only the reset synchronizer, whose first stage may go metastable,
# so its paths are cut. A unit laid out alone has no synchronizer, and its rst_ni stands for the
# synchronized reset, so it is timed like any other input.
if {[llength [get_cells -quiet -hierarchical *rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
