set clk_period 2222
set io_max [expr 0.5 * $clk_period]
set io_min 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs

# a unit's rst_n comes straight from the synchronizer flop at the top, so it gets a quarter period
set_input_delay -clock clk -max [expr 0.25 * $clk_period] [get_ports rst_n]
set_input_delay -clock clk -min $io_min [get_ports rst_n]
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# the top-level rst_n is asynchronous and only reaches the reset synchronizer, so it is not timed
# there. every unit below is reset from that synchronizer, so its rst_n is timed like a data input.
if {[get_cells -quiet u_rst_sync] ne ""} {
  set_false_path -from [get_ports rst_n]
}
