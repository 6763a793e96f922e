`verilator_config
// the bound checkers sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET
