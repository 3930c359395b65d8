set clk_period 2222
set io_max [expr 0.5 * $clk_period]
set io_min 50
set clk_uncertainty 50

# a module without a clock (a table) is timed against a virtual clock between the registers around it
set clk_port [get_ports -quiet clk]
if {$clk_port ne ""} {
  create_clock -name clk -period $clk_period $clk_port
} else {
  create_clock -name clk -period $clk_period
}
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

set is_top [expr {[get_cells -quiet u_rst_sync] ne ""}]
set reset_port [get_ports -quiet rst_n]
set inputs [delete_from_list [all_inputs] [get_ports -quiet {clk rst_n}]]

# a unit's ports are launched and captured by a neighbour on the same clock tree, whose registers see the
# clock as late as the unit's own. their delays are therefore taken against the clock at one register of
# the unit, which is the ideal edge before clock tree synthesis and the propagated clock after it. a fixed
# insertion delay does not fit every unit, because the tree of nzc_ctx is several times deeper than that
# of nzc_sched. the top's own ports keep the ideal edge, because their drivers and receivers are outside
# the block.
if {$is_top || $clk_port eq ""} {
  set port_clock {}
} else {
  set port_clock [list -reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]]
}

set_input_delay -clock clk {*}$port_clock -max $io_max $inputs
set_input_delay -clock clk {*}$port_clock -min $io_min $inputs

# a unit's rst_n comes straight from the synchronizer flop at the top, so it gets a quarter period
if {$reset_port ne ""} {
  set_input_delay -clock clk {*}$port_clock -max [expr 0.25 * $clk_period] $reset_port
  set_input_delay -clock clk {*}$port_clock -min $io_min $reset_port
}

# the neighbour that captures a unit's output takes it as arriving io_min after the clock and charges the
# hold uncertainty itself. the output is therefore held for io_min after the clock, which a minimum delay
# of uncertainty - io_min asks for, so the two units' hold budgets add up to the assembled path.
if {$is_top} {
  set output_min $io_min
} else {
  set output_min [expr {$clk_uncertainty - $io_min}]
}
set_output_delay -clock clk {*}$port_clock -max $io_max [all_outputs]
set_output_delay -clock clk {*}$port_clock -min $output_min [all_outputs]

# a module of an engine stage laid out alone takes the delays of its ports in the synthesized stage
# (syn/module_budget.tcl), in place of half a period. its neighbours in the stage are other modules, whose
# share of a path through a port is often far more or far less than half.
if {[info exists ::env(NZC_BUDGET)] && $::env(NZC_BUDGET) ne ""} {
  source $::env(NZC_BUDGET)
}

# the top-level rst_n is asynchronous and only reaches the reset synchronizer, so it is not timed
# there. every unit below is reset from that synchronizer, so its rst_n is timed like a data input.
if {$is_top} {
  set_false_path -from [get_ports rst_n]
}
