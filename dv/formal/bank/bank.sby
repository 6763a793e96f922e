[tasks]
own
progress
reach

[options]
own: mode bmc
progress: mode bmc
reach: mode cover
reach: depth 30
own: depth 30
progress: depth 36

[engines]
own: abc bmc3
progress: abc bmc3
reach: smtbmc bitwuzla

[script]
own: read_slang -D FORMAL --top ntw_bank_formal ntw_pkg.sv ntw_fifo.sv ntw_rr_arb.sv ntw_secded_enc.sv ntw_secded_dec.sv ntw_ram_1p.sv ntw_ram_1r1w.sv ntw_tag_pipe.sv ntw_data_array_stub.sv ntw_map_from_op.sv ntw_map_compose.sv ntw_map_apply.sv ntw_map_rebase.sv ntw_map_constant.sv ntw_map_segments.sv ntw_combine.sv ntw_fp32_add.sv ntw_atomic_alu.sv ntw_evict_wb.sv ntw_mshr_replay.sv ntw_mshr_chain.sv ntw_mshr.sv ntw_bank_reply.sv ntw_bank_walker.sv ntw_bank_pkg.sv ntw_bank_issue.sv ntw_bank_lookup.sv ntw_bank_data.sv ntw_bank.sv ntw_bank_formal_sva.sv ntw_bank_formal.sv
reach: read_slang -D FORMAL --top ntw_bank_formal ntw_pkg.sv ntw_fifo.sv ntw_rr_arb.sv ntw_secded_enc.sv ntw_secded_dec.sv ntw_ram_1p.sv ntw_ram_1r1w.sv ntw_tag_pipe.sv ntw_data_array_stub.sv ntw_map_from_op.sv ntw_map_compose.sv ntw_map_apply.sv ntw_map_rebase.sv ntw_map_constant.sv ntw_map_segments.sv ntw_combine.sv ntw_fp32_add.sv ntw_atomic_alu.sv ntw_evict_wb.sv ntw_mshr_replay.sv ntw_mshr_chain.sv ntw_mshr.sv ntw_bank_reply.sv ntw_bank_walker.sv ntw_bank_pkg.sv ntw_bank_issue.sv ntw_bank_lookup.sv ntw_bank_data.sv ntw_bank.sv ntw_bank_formal_sva.sv ntw_bank_formal.sv
progress: read_slang -D FORMAL -D BANK_PROGRESS --top ntw_bank_formal ntw_pkg.sv ntw_fifo.sv ntw_rr_arb.sv ntw_secded_enc.sv ntw_secded_dec.sv ntw_ram_1p.sv ntw_ram_1r1w.sv ntw_tag_pipe.sv ntw_data_array_stub.sv ntw_map_from_op.sv ntw_map_compose.sv ntw_map_apply.sv ntw_map_rebase.sv ntw_map_constant.sv ntw_map_segments.sv ntw_combine.sv ntw_fp32_add.sv ntw_atomic_alu.sv ntw_evict_wb.sv ntw_mshr_replay.sv ntw_mshr_chain.sv ntw_mshr.sv ntw_bank_reply.sv ntw_bank_walker.sv ntw_bank_pkg.sv ntw_bank_issue.sv ntw_bank_lookup.sv ntw_bank_data.sv ntw_bank.sv ntw_bank_progress_formal_sva.sv ntw_bank_formal.sv
prep -top ntw_bank_formal
async2sync
flatten
# line data is cut to free values. No opt pass runs before SymbiYosys's own preparation, which
# would fold the flops that keep a free initial value into constants.
select -set line_data t:$*ff* r:WIDTH=512 %i t:$mem_v2 r:WIDTH=512 %i %u
cutpoint @line_data
opt_clean
memory_map -formal
own: techmap
progress: techmap
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
../../../rtl/ntw_pkg.sv
../../../rtl/common/ntw_fifo.sv
../../../rtl/common/ntw_rr_arb.sv
../../../rtl/common/ntw_secded_enc.sv
../../../rtl/common/ntw_secded_dec.sv
../../../rtl/common/ntw_ram_1p.sv
../../../rtl/common/ntw_ram_1r1w.sv
../../../rtl/core/ntw_tag_pipe.sv
ntw_data_array_stub.sv
../../../rtl/core/ntw_map_from_op.sv
../../../rtl/core/ntw_map_compose.sv
../../../rtl/core/ntw_map_apply.sv
../../../rtl/core/ntw_map_rebase.sv
../../../rtl/core/ntw_map_constant.sv
../../../rtl/core/ntw_map_segments.sv
../../../rtl/core/ntw_combine.sv
../../../rtl/core/ntw_fp32_add.sv
../../../rtl/core/ntw_atomic_alu.sv
../../../rtl/core/ntw_evict_wb.sv
../../../rtl/core/ntw_mshr_replay.sv
../../../rtl/core/ntw_mshr_chain.sv
../../../rtl/core/ntw_mshr.sv
../../../rtl/core/ntw_bank_reply.sv
../../../rtl/core/ntw_bank_walker.sv
../../../rtl/core/ntw_bank_pkg.sv
../../../rtl/core/ntw_bank_issue.sv
../../../rtl/core/ntw_bank_lookup.sv
../../../rtl/core/ntw_bank_data.sv
../../../rtl/core/ntw_bank.sv
../../../rtl/assert/ntw_bank_formal_sva.sv
../../../rtl/assert/ntw_bank_progress_formal_sva.sv
ntw_bank_formal.sv
