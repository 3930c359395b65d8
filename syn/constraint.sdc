set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr 0.5 * $clk_period] $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max [expr 0.5 * $clk_period] [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# rst_n is synchronized inside the block, so only its deassertion edge is timed there
set_false_path -from [get_ports rst_n]
