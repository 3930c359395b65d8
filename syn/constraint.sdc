set clk_period 2222
set io_max [expr 0.5 * $clk_period]
set io_min 50

# smallest clock insertion delay of the nzc_sched layout (fast corner, 121.0 ps)
set clk_insertion_min 120

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set is_top [expr {[get_cells -quiet u_rst_sync] ne ""}]
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# port delays are taken against the ideal clock edge, but a unit's inputs are launched and its outputs
# captured by a neighbour on the same clock tree. the minimum delays of a unit therefore include the tree's
# insertion delay, or hold repair would delay every input register by the whole tree. the top's own ports
# keep the bare 50 ps, because their drivers and receivers are outside the block.
if {$is_top} {
  set in_min $io_min
  set out_min $io_min
} else {
  set in_min [expr $io_min + $clk_insertion_min]
  set out_min [expr $io_min - $clk_insertion_min]
}

set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $in_min $inputs

# a unit's rst_n comes straight from the synchronizer flop at the top, so it gets a quarter period
set_input_delay -clock clk -max [expr 0.25 * $clk_period] [get_ports rst_n]
set_input_delay -clock clk -min $in_min [get_ports rst_n]
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# the top-level rst_n is asynchronous and only reaches the reset synchronizer, so it is not timed
# there. every unit below is reset from that synchronizer, so its rst_n is timed like a data input.
if {$is_top} {
  set_false_path -from [get_ports rst_n]
}
