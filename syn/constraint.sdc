current_design fc_cdu

# 425 MHz in ASAP7 picoseconds
set clk_period 2353
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# ports are registered on both sides of the block boundary
set io_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock $io_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $io_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [all_outputs]

# rst_ni reaches only the asynchronous pins of the reset synchronizer, so its assertion has no
# clock relation, and its release is retimed inside the block
set_false_path -from [get_ports rst_ni]
