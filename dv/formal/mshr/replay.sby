[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
read_slang -D FORMAL --top ntw_mshr_replay_formal ntw_pkg.sv ntw_ram_1r1w.sv ntw_rr_arb.sv ntw_mshr_replay.sv ntw_mshr_replay_formal_sva.sv ntw_mshr_replay_formal.sv
prep -top ntw_mshr_replay_formal
memory_map
opt -full
async2sync

[files]
../../../rtl/ntw_pkg.sv
../../../rtl/common/ntw_ram_1r1w.sv
../../../rtl/common/ntw_rr_arb.sv
../../../rtl/core/ntw_mshr_replay.sv
../../../rtl/assert/ntw_mshr_replay_formal_sva.sv
ntw_mshr_replay_formal.sv
