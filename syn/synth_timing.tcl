foreach lib $::env(NZC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NZC_NETLIST)
link_design $::env(NZC_DESIGN)
read_sdc $::env(NZC_SDC)

# ideal clock and unbuffered resets before placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0
set internal [all_registers -data_pins]
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]
if {[llength $macros] > 0} {
  set internal [concat $internal [get_pins -of_objects $macros -filter "direction == input"]]
}
set endpoints [concat $internal [all_outputs]]

# worst path overall, then worst register to register path
report_checks -path_delay max -to $endpoints -fields {fanout} -digits 1
report_checks -path_delay max -from [all_registers -clock_pins] -to $internal -fields {fanout} -digits 1
report_checks -path_delay max -to $endpoints -group_path_count 50 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -slack_max 0 -format end -digits 1

# worst slack of the endpoints inside each top-level instance
set worst [dict create]
foreach pin $endpoints {
  set parts [split [get_full_name $pin] "/"]
  set owner [expr {[llength $parts] > 2 ? [lindex $parts 0] : "(top)"}]
  set slack [get_property $pin slack_max]
  if {![dict exists $worst $owner] || $slack < [dict get $worst $owner]} {
    dict set worst $owner $slack
  }
}
foreach owner [lsort [dict keys $worst]] {
  puts [format "worst slack %-24s %8.1f" $owner [dict get $worst $owner]]
}
