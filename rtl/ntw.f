rtl/ntw_pkg.sv
rtl/common/ntw_fifo.sv
rtl/common/ntw_rr_arb.sv
rtl/common/ntw_rst_sync.sv
rtl/common/ntw_secded_enc.sv
rtl/common/ntw_secded_dec.sv
rtl/common/ntw_ram_1p.sv
rtl/common/ntw_ram_1r1w.sv
rtl/core/ntw_req_port.sv
rtl/core/ntw_bank_router.sv
rtl/core/ntw_bank.sv
rtl/core/ntw_devmem_port.sv
rtl/core/ntw_host_agent.sv
rtl/core/ntw_bias_tracker.sv
rtl/core/ntw_ctrl.sv
rtl/ntw_top.sv
