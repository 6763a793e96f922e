`verilator_config
// the bound checkers sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET
// testbench models index their bookkeeping with full-width integers
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/bank/tb_*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/bank/tb_*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/bank/tb_*"
// models update their bookkeeping immediately inside clocked blocks
lint_off -rule BLKSEQ -file "*dv/unit/bank/tb_*"
// the small build's eight ways leave the top way bit of the unit ports unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ntw_tag_pipe.sv" -match "*way'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ntw_data_array.sv" -match "*way'*"
// the alu checker takes the alu's parameter list whole and reads only some of it
lint_off -rule UNUSEDPARAM -file "*rtl/assert/ntw_atomic_alu_sva.sv"
