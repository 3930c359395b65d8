`verilator_config
// the functional copies are written by yosys, and lint covers the RTL they replace
lint_off -file "*build/syn/gate/*"
