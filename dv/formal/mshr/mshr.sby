[tasks]
cover
bmc
prove
snoop_cover: snooped
snoop_bmc: snooped

[options]
bmc: mode bmc
cover: mode cover
cover: depth 24
bmc: depth 20
prove: mode prove
snoop_cover: mode cover
snoop_cover: depth 30
snoop_bmc: mode bmc
snoop_bmc: depth 51

[engines]
bmc: smtbmc yices
cover: smtbmc yices
prove: abc pdr
snoop_cover: smtbmc yices
snoop_bmc: abc bmc3

[script]
~snooped: read_slang -D FORMAL --top ntw_mshr_formal ntw_pkg.sv ntw_rr_arb.sv ntw_rr_arb_hold.sv ntw_ram_1r1w.sv ntw_mshr_replay.sv ntw_map_add.sv ntw_map_clamp.sv ntw_map_apply.sv ntw_map_rebase.sv ntw_map_constant.sv ntw_mshr_chain.sv ntw_mshr.sv ntw_mshr_formal_sva.sv ntw_mshr_formal.sv
snooped: read_slang -D FORMAL -D MSHR_SNOOP --top ntw_mshr_formal ntw_pkg.sv ntw_rr_arb.sv ntw_rr_arb_hold.sv ntw_ram_1r1w.sv ntw_mshr_replay.sv ntw_map_add.sv ntw_map_clamp.sv ntw_map_apply.sv ntw_map_rebase.sv ntw_map_constant.sv ntw_mshr_chain.sv ntw_mshr.sv ntw_mshr_formal_sva.sv ntw_mshr_formal.sv
prep -top ntw_mshr_formal
memory_map
opt -full
async2sync

[files]
../../../rtl/ntw_pkg.sv
../../../rtl/common/ntw_rr_arb.sv
../../../rtl/common/ntw_rr_arb_hold.sv
../../../rtl/common/ntw_ram_1r1w.sv
../../../rtl/core/ntw_mshr_replay.sv
../../../rtl/core/ntw_map_add.sv
../../../rtl/core/ntw_map_clamp.sv
../../../rtl/core/ntw_map_apply.sv
../../../rtl/core/ntw_map_rebase.sv
../../../rtl/core/ntw_map_constant.sv
../../../rtl/core/ntw_mshr_chain.sv
../../../rtl/core/ntw_mshr.sv
../../../rtl/assert/ntw_mshr_formal_sva.sv
ntw_mshr_formal.sv
