`verilator_config
// the cover checkers take whole buses of which each cover point reads a few fields
lint_off -file "*dv/coverage/*"
