[tasks]
bmc_inputs2
prove_inputs2

[options]
bmc_inputs2: mode bmc
bmc_inputs2: depth 8
prove_inputs2: mode prove

[engines]
bmc_inputs2: smtbmc yices
prove_inputs2: abc pdr

[script]
read_slang -D FORMAL -G Inputs=2 --top ntw_combine_formal ntw_pkg.sv ntw_map_add.sv ntw_map_clamp.sv ntw_map_apply.sv ntw_map_compose.sv ntw_map_from_op.sv ntw_map_rebase.sv ntw_map_segments.sv ntw_combine.sv ntw_combine_sva.sv ntw_combine_formal.sv
prep -top ntw_combine_formal
async2sync

[files]
../../../rtl/ntw_pkg.sv
../../../rtl/core/ntw_map_add.sv
../../../rtl/core/ntw_map_clamp.sv
../../../rtl/core/ntw_map_apply.sv
../../../rtl/core/ntw_map_compose.sv
../../../rtl/core/ntw_map_from_op.sv
../../../rtl/core/ntw_map_rebase.sv
../../../rtl/core/ntw_map_segments.sv
../../../rtl/core/ntw_combine.sv
../../../rtl/assert/ntw_combine_sva.sv
ntw_combine_formal.sv
