`verilator_config
// package constants serve the units that need them; each unit uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/ntw_pkg.sv"
