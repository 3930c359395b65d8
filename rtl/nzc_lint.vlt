`verilator_config

// checkers use the asynchronous reset as a disable condition of clocked properties
lint_off -rule SYNCASYNCNET -file "*rtl/sva/*"

// the package documents the interface constants even where no unit of this build reads them
lint_off -rule UNUSEDPARAM -file "*rtl/nzc_pkg.sv"

// a checker takes the whole port list of the unit it is bound to, and most checks read a few fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/sva/*"
