foreach lib $::env(NZC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NZC_NETLIST)
link_design $::env(NZC_DESIGN)
read_sdc $::env(NZC_SDC)

# ideal clock and unbuffered resets before placement, so only data pins are timed: setup at the slow
# corner (max) and hold at the fast one (min)
set sta_recovery_removal_checks_enabled 0
set delay $::env(NZC_DELAY)
set slack_property slack_$delay

# launch and capture points, each owned by the top-level instance it sits in
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]
set captures [all_registers -data_pins]
set launches [all_registers -clock_pins]
if {[llength $macros] > 0} {
  set captures [concat $captures [get_pins -of_objects $macros -filter "direction == input"]]
  set launches [concat $launches [get_pins -of_objects $macros -filter "lib_pin_name =~ *clk"]]
}

proc owner {pin} {
  set parts [split [get_full_name $pin] "/"]
  expr {[llength $parts] > 2 ? [lindex $parts 0] : "(top)"}
}

set ends [dict create]
foreach pin $captures {
  dict lappend ends [owner $pin] $pin
}
set starts [dict create]
foreach pin $launches {
  dict lappend starts [owner $pin] $pin
}
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set endpoints [concat $captures [all_outputs]]

proc describe {paths} {
  if {[llength $paths] == 0} {
    return [format "%8s  %s" "-" "no path"]
  }
  set path [lindex $paths 0]
  format "%8.1f  %s -> %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]
}

# the reset synchronizer drives the reset of every unit through one net, which is buffered only in layout.
# its paths are listed apart and left out of everything below. the engine alone has no synchronizer.
if {[dict exists $starts u_rst_sync]} {
  set reset_starts [dict get $starts u_rst_sync]
  dict unset starts u_rst_sync
  puts "reset   [format %-22s u_rst_sync] [describe [find_timing_paths -path_delay $delay -from $reset_starts]]"
}
set timed_starts [concat {*}[dict values $starts] $inputs]

# worst path overall, then the failing endpoints
report_checks -path_delay $delay -from $timed_starts -to $endpoints -fields {fanout} -digits 1
set failing [find_timing_paths -path_delay $delay -from $timed_starts -to $endpoints -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
puts "failing endpoints: [llength $failing] of [llength $endpoints]"
foreach path [lrange $failing 0 49] {
  puts "failing [describe [list $path]]"
}

# paths that stay inside one instance, and paths from its registers and macros into any other
set worst_between ""
foreach unit [lsort [dict keys $starts]] {
  set others {}
  dict for {name pins} $ends {
    if {$name ne $unit} {
      set others [concat $others $pins]
    }
  }
  set from [dict get $starts $unit]
  if {[dict exists $ends $unit]} {
    puts "inside  [format %-22s $unit] [describe [find_timing_paths -path_delay $delay \
      -from $from -to [dict get $ends $unit]]]"
  }
  set paths [find_timing_paths -path_delay $delay -from $from -to $others]
  puts "leaving [format %-22s $unit] [describe $paths]"
  if {[llength $paths] > 0} {
    set slack [get_property [lindex $paths 0] slack]
    if {$worst_between eq "" || $slack < [lindex $worst_between 0]} {
      set worst_between [list $slack [get_property [lindex $paths 0] startpoint] \
        [get_property [lindex $paths 0] endpoint]]
    }
  }
}

# every pair of instances of which one matches NZC_PAIRS, in both directions, where a path joins them
if {[info exists ::env(NZC_PAIRS)] && $::env(NZC_PAIRS) ne ""} {
  foreach unit [lsort [dict keys $starts]] {
    foreach name [lsort [dict keys $ends]] {
      if {$name eq $unit || !([string match $::env(NZC_PAIRS) $unit] || [string match $::env(NZC_PAIRS) $name])} {
        continue
      }
      set paths [find_timing_paths -path_delay $delay -from [dict get $starts $unit] -to [dict get $ends $name]]
      if {[llength $paths] > 0} {
        puts "pair    [format %-22s $unit] [format %-22s $name] [describe $paths]"
      }
    }
  }
}

# the block's own ports
puts "inputs  [format %-22s (top)] [describe [find_timing_paths -path_delay $delay -from $inputs]]"
puts "outputs [format %-22s (top)] [describe [find_timing_paths -path_delay $delay -from $timed_starts \
  -to [all_outputs]]]"

if {$worst_between ne ""} {
  puts "worst path between instances"
  report_checks -path_delay $delay -from [lindex $worst_between 1] -to [lindex $worst_between 2] \
    -fields {fanout} -digits 1
}
