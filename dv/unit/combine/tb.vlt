`verilator_config
// testbench loop and port indices are 32-bit integers of which only the low bits select
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/combine/tb_*.sv" -match "*Bits of function variable*"
// the bound checker's disable iff samples the asynchronous reset; the design flops never do
lint_off -rule SYNCASYNCNET -file "*dv/unit/combine/tb_combine.sv"
