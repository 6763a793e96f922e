`verilator_config
// the bound checkers sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET
// testbench helpers index the model with full-width integers
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mem/tb_*"
// testbench models mix integer and field widths in their bookkeeping
lint_off -rule WIDTHEXPAND -file "*dv/unit/mem/tb_*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/mem/tb_*"
