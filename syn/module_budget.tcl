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
# the port give the requirement
proc port_time {pin prefix delay} {
  set input [expr {[get_property $pin direction] eq "input"}]
  set arrival ""
  set required ""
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
    } elseif {$inside == $input} {
      set value [lindex $times 1]
      if {$required eq "" || ($delay eq "max" ? $value < $required : $value > $required)} {
        set required $value
      }
    }
  }
  sta::PinConnectedPinIterator_finish $iterator
  return [list $arrival $required]
}

# the path through a port bit is cut where half its slack lies on either side, so the two modules that
# share the bit are given budgets that add up to the stage's own. a failing path keeps the stage's
# arrival and requirement, so no budget is looser than the stage.
set budget [dict create]
foreach instance $instances {
  set prefix [get_full_name $instance]
  foreach pin [get_pins $prefix/*] {
    set port [regsub {\[\d+\]$} [lindex [split [get_full_name $pin] "/"] end] ""]
    if {$port in {clk rst_n}} {
      continue
    }
    set direction [get_property $pin direction]
    lassign [port_time $pin $prefix $delay] arrival required
    if {$arrival eq "" && $required eq ""} {
      continue
    }
    if {$arrival eq ""} {
      set cut $required
    } elseif {$required eq ""} {
      set cut $arrival
    } elseif {$delay eq "max"} {
      set cut [expr {$direction eq "input" ? max($arrival, ($arrival + $required) / 2.0) \
        : min($required, ($arrival + $required) / 2.0)}]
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

set file [open $::env(NZC_BUDGET_OUT) w]
puts $file "# $delay delays of the ports of $module in $::env(NZC_DESIGN), halfway through the slack of each port"
dict for {key value} $budget {
  lassign $key direction port
  set command [expr {$direction eq "input" ? "set_input_delay" : "set_output_delay"}]
  puts $file [format "%s -clock clk {*}\$port_clock -%s %.1f \[get_ports {%s}\]" $command $delay $value $port]
}
close $file
puts "module_budget: $module, [llength $instances] instances, [dict size $budget] ports, $delay delays"
