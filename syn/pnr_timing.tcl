read_db $::env(NZC_RESULTS)/6_final.odb
define_corners WC BC
foreach lib $::env(NZC_WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(NZC_BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
read_sdc $::env(NZC_RESULTS)/6_final.sdc
read_spef $::env(NZC_RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

foreach corner {WC BC} {
  puts "corner $corner"
  report_checks -corner $corner -path_delay max -fields {fanout} -digits 1
  report_checks -corner $corner -path_delay min -fields {fanout} -digits 1
}

# summary for the results table
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts "summary nets $signal_nets routed $routed_nets"

# worst slack of any path group, recovery and removal included
proc worst_slack {corner delay} {
  sta::redirect_string_begin
  report_checks -corner $corner -path_delay $delay -format slack_only -digits 1
  set groups [sta::redirect_string_end]
  set worst ""
  foreach {line name slack} [regexp -all -inline -line {^(\S+)\s+(-?[0-9.]+)$} $groups] {
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

foreach corner {WC BC} {
  puts "summary setup $corner [worst_slack $corner max]"
  puts "summary hold $corner [worst_slack $corner min]"
}
report_design_area
