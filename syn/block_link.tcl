yosys -import
set link_top $::env(NZC_LINK_TOP)

set stat_args {}
foreach lib $::env(NZC_LIB_FILES) {
  read_liberty -lib $lib
  lappend stat_args -liberty $lib
}

# unit netlists share module names (RAM wrappers, common modules and the names yosys gives parameterized
# copies), so every module below a unit's top is renamed after the unit as soon as it is read
set known [tee -q -s result.string select -list-mod *]
foreach entry $::env(NZC_UNIT_NETLISTS) {
  lassign [split $entry "="] top netlist
  read_verilog $netlist
  foreach module [tee -q -s result.string select -list-mod *] {
    if {[lsearch -exact $known $module] < 0 && $module ne $top} {
      yosys rename $module ${top}__$module
      chtype -map $module ${top}__$module
      lappend known ${top}__$module
    }
  }
  lappend known $top
}

# the top's own logic, in which every unit is a black box that still carries its parameters
read_verilog $::env(NZC_GLUE)
set text [tee -q -s result.string dump $link_top/t:nzc_*]
foreach {match name} [regexp -all -inline {parameter \\(\S+)} $text] {
  setparam -unset $name $link_top/t:nzc_*
}

# a unit synthesized with other parameters than the top's shows up as a port of another width. units
# named in NZC_BLOCK_OPEN have no netlist yet and stay black boxes.
if {$::env(NZC_BLOCK_OPEN) eq ""} {
  set log [tee -s result.string hierarchy -check -top $link_top]
} else {
  set log [tee -s result.string hierarchy -top $link_top]
}
if {[regexp {Resizing cell port[^\n]*} $log mismatch]} {
  error "unit port width differs from the top: $mismatch"
}
if {$::env(NZC_BLOCK_OPEN) eq ""} {
  check -assert
}

tee -o $::env(NZC_BLOCK_STAT) stat -top $link_top {*}$stat_args
write_verilog -noattr $::env(NZC_BLOCK_NETLIST)
