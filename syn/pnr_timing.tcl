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
