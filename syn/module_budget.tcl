foreach lib $::env(NZC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NZC_NETLIST)
link_design $::env(NZC_DESIGN)
read_sdc $::env(NZC_SDC)

set module $::env(NZC_BUDGET_MODULE)
set delay $::env(NZC_DELAY)
set period [get_property [get_clocks clk] period]
set uncertainty $::clk_uncertainty

# every instance of the module, whatever name yosys gave its parameter set
set instances {}
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  if {$ref eq $module || [string match "${module}\$*" $ref]} {
    lappend instances $cell
  }
}
if {[llength $instances] == 0} {
  puts stderr "module_budget: no instance of $module in $::env(NZC_DESIGN)"
  exit 1
}

proc finite {value} {
  expr {[string is double -strict $value] && abs($value) < 1e20}
}

# arrival and required time of a leaf pin, the latest and earliest for max, the earliest and latest for
# min, or an empty list where no timed path passes
proc pin_times {pin delay} {
  set arrivals {}
  set requireds {}
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_${delay}_$edge]
    set slack [get_property $pin slack_${delay}_$edge]
    if {[finite $arrival] && [finite $slack]} {
      lappend arrivals $arrival
      lappend requireds [expr {$delay eq "max" ? $arrival + $slack : $arrival - $slack}]
    }
  }
  if {[llength $arrivals] == 0} {
    return {}
  }
  if {$delay eq "max"} {
    return [list [tcl::mathfunc::max {*}$arrivals] [tcl::mathfunc::min {*}$requireds]]
  }
  return [list [tcl::mathfunc::min {*}$arrivals] [tcl::mathfunc::max {*}$requireds]]
}

# the time at a port bit of an instance: the driver gives the arrival, and the loads on the far side of
# the port give the requirement. the bit is bare where the far side holds no cell of the stage, only its
# ports.
proc port_time {pin prefix delay} {
  set input [expr {[get_property $pin direction] eq "input"}]
  set arrival ""
  set required ""
  set bare 1
  set iterator [sta::Pin_connected_pin_iterator $pin]
  while {[sta::PinConnectedPinIterator_has_next $iterator]} {
    set other [sta::PinConnectedPinIterator_next $iterator]
    if {[sta::Pin_is_hierarchical $other]} {
      continue
    }
    set inside [string match "$prefix/*" [get_full_name $other]]
    set times [pin_times $other $delay]
    if {$times eq ""} {
      continue
    }
    if {[sta::Pin_is_driver $other]} {
      set arrival [lindex $times 0]
      if {$input && ![sta::Pin_is_top_level_port $other]} {
        set bare 0
      }
    } elseif {$inside == $input} {
      set value [lindex $times 1]
      if {$required eq "" || ($delay eq "max" ? $value < $required : $value > $required)} {
        set required $value
      }
      if {!$input && ![sta::Pin_is_top_level_port $other]} {
        set bare 0
      }
    }
  }
  sta::PinConnectedPinIterator_finish $iterator
  return [list $arrival $required $bare]
}

# setup: half the slack of the worst path through a port bit is split evenly between its two sides and
# half in proportion to their delays, the latter by stretching the path to the period. a module that the
# path only passes through keeps a share, and so does the short side of a port. hold: the bit is placed
# halfway through the slack. either way two modules that share a bit get budgets that add up to no more
# than the stage's own, and a failing path keeps the stage's arrival and requirement, so no budget is
# looser than the stage.
#
# a bare bit keeps the stage's arrival or requirement for setup as well. its far side is the stage's own
# port delay, which is already the neighbour's share, and no cell of the stage could use slack placed
# there. a split would count the half period of a stage input as delay, and a module that passes such an
# input on to another module would keep only a small part of the slack.
set available [expr {$period - $uncertainty}]
set budget [dict create]
foreach instance $instances {
  set prefix [get_full_name $instance]
  foreach pin [get_pins $prefix/*] {
    set port [lindex [split [get_full_name $pin] "/"] end]
    if {$port in {clk rst_n}} {
      continue
    }
    set direction [get_property $pin direction]
    lassign [port_time $pin $prefix $delay] arrival required bare

    # a bit that no path of the stage times, such as a constant input or an unused output, is taken to
    # meet a register right at the port, so its delays are the unit's minimum delay
    if {($direction eq "input" && $arrival eq "") || ($direction eq "output" && $required eq "")} {
      set cut [expr {$direction eq "input" ? $::io_min : $available - $::io_min}]
      if {$delay eq "min"} {
        set cut [expr {$direction eq "input" ? $::io_min : $uncertainty - $::io_min}]
      }
    } elseif {$arrival eq ""} {
      set cut $required
    } elseif {$required eq ""} {
      set cut $arrival
    } elseif {$delay eq "max"} {
      if {$required >= $arrival && !$bare} {
        set stretched [expr {$arrival * $available / ($available - $required + $arrival)}]
        set cut [expr {(($arrival + $required) / 2.0 + $stretched) / 2.0}]
      } else {
        set cut [expr {$direction eq "input" ? $arrival : $required}]
      }
    } else {
      set cut [expr {$direction eq "input" ? min($arrival, ($arrival + $required) / 2.0) \
        : max($required, ($arrival + $required) / 2.0)}]
    }
    if {$direction eq "input"} {
      set value $cut
    } elseif {$delay eq "max"} {
      set value [expr {$period - $uncertainty - $cut}]
    } else {
      set value [expr {$uncertainty - $cut}]
    }
    set key [list $direction $port]
    if {![dict exists $budget $key]} {
      dict set budget $key $value
    } elseif {($delay eq "max") == ($value > [dict get $budget $key])} {
      dict set budget $key $value
    }
  }
}

# one delay a bit. a module laid out with fewer taps than in the stage has only the low bits of a bus.
set file [open $::env(NZC_BUDGET_OUT) w]
puts $file "# $delay delays of the ports of $module, from their timing in $::env(NZC_DESIGN)"
foreach direction {input output} {
  set command [expr {$direction eq "input" ? "set_input_delay" : "set_output_delay"}]
  puts $file "foreach {budget_bit budget_delay} {"
  dict for {key value} $budget {
    if {[lindex $key 0] eq $direction} {
      puts $file [format "  {%s} %.1f" [lindex $key 1] $value]
    }
  }
  puts $file "} {"
  puts $file "  set budget_port \[get_ports -quiet \$budget_bit\]"
  puts $file "  if {\$budget_port ne \"\"} {"
  puts $file "    $command -clock clk {*}\$port_clock -$delay \$budget_delay \$budget_port"
  puts $file "  }"
  puts $file "}"
}
close $file
puts "module_budget: $module, [llength $instances] instances, [dict size $budget] port bits, $delay delays"
