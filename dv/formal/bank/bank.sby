[tasks]
own_host: owning
own_device: owning
own_apply: owning
own_host_focus: owning
own_apply_focus: owning
reach_apply: witnessing
reach_fill: witnessing
reach_chain: witnessing
reach_upgrade: witnessing
reach_regrant: witnessing
reach_convert: witnessing
reach_snoop: witnessing
reach_hold: witnessing
reach_regrant_focus: witnessing
reach_upgrade_focus: witnessing
progress_full: witnessing
progress_late: witnessing
progress_head: progressing
progress_intake: progressing
progress_snoop: progressing
progress_mshr: progressing
progress_chain: progressing
progress_reply: progressing

[options]
owning: mode bmc
progressing: mode bmc
witnessing: mode bmc
witnessing: vcd off
own_host: depth 16
own_device: depth 16
own_apply: depth 16
own_host_focus: depth 24
own_apply_focus: depth 24
reach_apply: depth 16
reach_fill: depth 16
reach_chain: depth 16
reach_snoop: depth 16
reach_upgrade: depth 24
reach_regrant: depth 24
reach_convert: depth 24
reach_hold: depth 24
reach_regrant_focus: depth 24
reach_upgrade_focus: depth 24
progress_full: depth 16
progress_late: depth 62
progress_head: depth 25
progress_intake: depth 19
progress_snoop: depth 31
progress_mshr: depth 38
progress_chain: depth 36
progress_reply: depth 27

[engines]
owning: abc bmc3
progressing: abc bmc3
witnessing: abc bmc3

[script]
--pycode-begin--
checks = {
    "own_host": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=1",
    "own_device": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=2",
    "own_apply": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=4",
    "own_host_focus": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=1 -D BANK_REACH_FOCUS",
    "own_apply_focus": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=4 -D BANK_REACH_FOCUS",
    "reach_apply": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=0 -D BANK_REACH_WITNESS -D BANK_REACH_CASES=4",
    "reach_fill": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=0 -D BANK_REACH_WITNESS -D BANK_REACH_CASES=8",
    "reach_chain": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=0 -D BANK_REACH_WITNESS -D BANK_REACH_CASES=16",
    "reach_upgrade": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=0 -D BANK_REACH_WITNESS -D BANK_REACH_CASES=256",
    "reach_regrant": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=0 -D BANK_REACH_WITNESS -D BANK_REACH_CASES=512",
    "reach_convert": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=0 -D BANK_REACH_WITNESS -D BANK_REACH_CASES=1024",
    "reach_hold": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=0 -D BANK_REACH_WITNESS -D BANK_REACH_CASES=2048",
    "reach_regrant_focus": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=0 -D BANK_REACH_WITNESS -D BANK_REACH_CASES=512 -D BANK_REACH_FOCUS",
    "reach_upgrade_focus": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=0 -D BANK_REACH_WITNESS -D BANK_REACH_CASES=256 -D BANK_REACH_FOCUS",
    "reach_snoop": "-D BANK_ONE_SET -D BANK_OWN_CHECKS=0 -D BANK_REACH_WITNESS -D BANK_REACH_CASES=4096",
    "progress_full": "-D BANK_PROGRESS -D BANK_PROGRESS_CHECKS=0 -D BANK_PROGRESS_WITNESS",
    "progress_late": "-D BANK_PROGRESS -D BANK_PROGRESS_CHECKS=0 -D BANK_PROGRESS_LATE_WITNESS=12",
    "progress_head": "-D BANK_PROGRESS -D BANK_PROGRESS_CHECKS=1",
    "progress_intake": "-D BANK_PROGRESS -D BANK_PROGRESS_CHECKS=2",
    "progress_snoop": "-D BANK_PROGRESS -D BANK_PROGRESS_CHECKS=4",
    "progress_mshr": "-D BANK_PROGRESS -D BANK_PROGRESS_CHECKS=8",
    "progress_chain": "-D BANK_PROGRESS -D BANK_PROGRESS_CHECKS=16",
    "progress_reply": "-D BANK_PROGRESS -D BANK_PROGRESS_CHECKS=32",
}
checker = "ntw_bank_progress_formal_sva.sv" if task.startswith("progress") else "ntw_bank_formal_sva.sv"
output("read_slang -D FORMAL %s --top ntw_bank_formal ntw_pkg.sv ntw_fifo.sv ntw_rr_arb.sv ntw_rr_arb_reg.sv ntw_rr_arb_hold.sv ntw_secded_enc.sv ntw_secded_dec.sv ntw_ram_1p.sv ntw_ram_1r1w.sv ntw_tag_pipe.sv ntw_data_array_stub.sv ntw_map_from_op.sv ntw_map_add.sv ntw_map_clamp.sv ntw_map_compose.sv ntw_map_apply.sv ntw_map_rebase.sv ntw_map_constant.sv ntw_map_segments.sv ntw_combine.sv ntw_fp32_add.sv ntw_atomic_alu.sv ntw_evict_wb.sv ntw_mshr_replay.sv ntw_mshr_chain.sv ntw_mshr.sv ntw_bank_reply.sv ntw_bank_walker.sv ntw_bank_pkg.sv ntw_bank_issue.sv ntw_bank_lookup.sv ntw_bank_data.sv ntw_bank.sv %s ntw_bank_formal.sv" % (checks[task], checker))
--pycode-end--
prep -top ntw_bank_formal
async2sync
flatten
# line data is cut to free values. No opt pass runs before SymbiYosys's own preparation, which
# would fold the flops that keep a free initial value into constants.
select -set line_data t:$*ff* r:WIDTH=512 %i t:$mem_v2 r:WIDTH=512 %i %u
cutpoint @line_data
# word data: the operands and maps of the combining unit and chains, and the atomic unit's
# result and start value, which decide only whether an atomic writes its word. The count
# stops the run if a signal is renamed, rather than leaving it uncut.
select -assert-count 7 w:dut.combine_operand_s1 w:dut.u_combine.level_map w:dut.u_combine.segment_map_s4 w:dut.combine_segment_map_s5 w:dut.u_chain.pool_map_q w:dut.u_alu.s6_result_q w:dut.u_alu.s6_start_q %u %u %u %u %u %u
cutpoint w:dut.combine_operand_s1 w:dut.u_combine.level_map w:dut.u_combine.segment_map_s4 w:dut.combine_segment_map_s5 w:dut.u_chain.pool_map_q w:dut.u_alu.s6_result_q w:dut.u_alu.s6_start_q %u %u %u %u %u %u
opt_clean
owning: techmap
witnessing: techmap
progressing: techmap
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
../../../rtl/ntw_pkg.sv
../../../rtl/common/ntw_fifo.sv
../../../rtl/common/ntw_rr_arb.sv
../../../rtl/common/ntw_rr_arb_reg.sv
../../../rtl/common/ntw_rr_arb_hold.sv
../../../rtl/common/ntw_secded_enc.sv
../../../rtl/common/ntw_secded_dec.sv
../../../rtl/common/ntw_ram_1p.sv
../../../rtl/common/ntw_ram_1r1w.sv
../../../rtl/core/ntw_tag_pipe.sv
ntw_data_array_stub.sv
../../../rtl/core/ntw_map_from_op.sv
../../../rtl/core/ntw_map_add.sv
../../../rtl/core/ntw_map_clamp.sv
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
