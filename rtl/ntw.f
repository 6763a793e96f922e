rtl/ntw_pkg.sv
rtl/common/ntw_fifo.sv
rtl/common/ntw_rr_arb.sv
rtl/common/ntw_rr_arb_reg.sv
rtl/common/ntw_rr_arb_hold.sv
rtl/common/ntw_rst_sync.sv
rtl/common/ntw_secded_enc.sv
rtl/common/ntw_secded_dec.sv
rtl/common/ntw_ram_1p.sv
rtl/common/ntw_ram_1r1w.sv
rtl/core/ntw_req_port.sv
rtl/core/ntw_bank_queue.sv
rtl/core/ntw_bank_router.sv
rtl/core/ntw_map_from_op.sv
rtl/core/ntw_map_add.sv
rtl/core/ntw_map_clamp.sv
rtl/core/ntw_map_compose.sv
rtl/core/ntw_map_rebase.sv
rtl/core/ntw_map_constant.sv
rtl/core/ntw_map_apply.sv
rtl/core/ntw_map_segments.sv
rtl/core/ntw_combine.sv
rtl/core/ntw_fp32_add.sv
rtl/core/ntw_atomic_alu.sv
rtl/core/ntw_tag_pipe.sv
rtl/core/ntw_data_array.sv
rtl/core/ntw_mshr_replay.sv
rtl/core/ntw_mshr_chain.sv
rtl/core/ntw_mshr.sv
rtl/core/ntw_evict_wb.sv
rtl/core/ntw_bank_reply.sv
rtl/core/ntw_bank_walker.sv
rtl/core/ntw_bank_pkg.sv
rtl/core/ntw_bank_issue.sv
rtl/core/ntw_bank_lookup.sv
rtl/core/ntw_bank_data.sv
rtl/core/ntw_bank.sv
rtl/core/ntw_devmem_port.sv
rtl/core/ntw_host_agent.sv
rtl/core/ntw_bias_walker.sv
rtl/core/ntw_bias_pkg.sv
rtl/core/ntw_bias_lookup.sv
rtl/core/ntw_bias_table.sv
rtl/core/ntw_bias_snoop_reads.sv
rtl/core/ntw_bias_tracker.sv
rtl/core/ntw_ctrl_log.sv
rtl/core/ntw_ctrl_counters.sv
rtl/core/ntw_ctrl.sv
rtl/ntw_top.sv
