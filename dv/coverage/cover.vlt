`verilator_config
// the cover checkers take whole buses of which each cover point reads a few fields
lint_off -file "*dv/coverage/*"

// line and branch points only in the design; testbenches, models and bound checkers are
// verification code, and counting them would only slow the coverage builds
coverage_off -file "*dv/*"
coverage_off -file "*rtl/assert/*"
