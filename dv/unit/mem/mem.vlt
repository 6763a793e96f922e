`verilator_config
// the bound checkers sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET
// testbench helpers index the model with full-width integers
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mem/tb_*"
