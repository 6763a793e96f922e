MEM_BUILD := $(BUILD)/mem
MEM_COMMON := rtl/ntw_pkg.sv rtl/common/ntw_fifo.sv rtl/common/ntw_rr_arb.sv \
  rtl/common/ntw_ram_1r1w.sv rtl/common/ntw_ram_1p.sv
MEM_ARB := rtl/common/ntw_rr_arb_reg.sv rtl/assert/ntw_rr_arb_reg_sva.sv
MEM_VFLAGS := --binary --timing -Wall --assert --x-initial unique --x-assign unique \
  -j 2 rtl/lint.vlt dv/unit/mem/mem.vlt
MEM_SEED ?= 7
MEM_PLUSARGS ?=
MEM_RUN := +verilator+rand+reset+2 +verilator+seed+$(MEM_SEED) $(MEM_PLUSARGS)

.PHONY: mem-evict-wb mem-devmem-port mem-bias-tracker mem-host-agent

$(MEM_BUILD)/evict_wb/Vtb_evict_wb: $(MEM_COMMON) $(MEM_ARB) rtl/core/ntw_evict_wb.sv \
    rtl/assert/ntw_evict_wb_sva.sv dv/unit/mem/tb_evict_wb.sv dv/unit/mem/mem.vlt
	mkdir -p $(MEM_BUILD)/evict_wb
	$(VERILATOR) $(MEM_VFLAGS) --Mdir $(MEM_BUILD)/evict_wb --top-module tb_evict_wb \
	  $(MEM_COMMON) $(MEM_ARB) rtl/core/ntw_evict_wb.sv rtl/assert/ntw_evict_wb_sva.sv \
	  dv/unit/mem/tb_evict_wb.sv

mem-evict-wb: $(MEM_BUILD)/evict_wb/Vtb_evict_wb
	$< $(MEM_RUN) || { echo "TEST FAILED"; exit 1; }

$(MEM_BUILD)/devmem_port/Vtb_devmem_port: $(MEM_COMMON) $(MEM_ARB) rtl/core/ntw_devmem_port.sv \
    rtl/assert/ntw_devmem_port_sva.sv dv/unit/mem/tb_devmem_port.sv dv/unit/mem/mem.vlt
	mkdir -p $(MEM_BUILD)/devmem_port
	$(VERILATOR) $(MEM_VFLAGS) --Mdir $(MEM_BUILD)/devmem_port --top-module tb_devmem_port \
	  $(MEM_COMMON) $(MEM_ARB) rtl/core/ntw_devmem_port.sv rtl/assert/ntw_devmem_port_sva.sv \
	  dv/unit/mem/tb_devmem_port.sv

mem-devmem-port: $(MEM_BUILD)/devmem_port/Vtb_devmem_port
	$< $(MEM_RUN) || { echo "TEST FAILED"; exit 1; }

MEM_BIAS := rtl/core/ntw_bias_pkg.sv rtl/core/ntw_bias_walker.sv rtl/core/ntw_bias_lookup.sv \
  rtl/core/ntw_bias_table.sv rtl/core/ntw_bias_snoop_reads.sv rtl/core/ntw_bias_tracker.sv \
  rtl/assert/ntw_bias_walker_sva.sv rtl/assert/ntw_bias_lookup_sva.sv \
  rtl/assert/ntw_bias_table_sva.sv rtl/assert/ntw_bias_snoop_reads_sva.sv \
  rtl/assert/ntw_bias_tracker_sva.sv

$(MEM_BUILD)/bias_tracker/Vtb_bias_tracker: $(MEM_COMMON) $(MEM_BIAS) dv/unit/mem/tb_bias_tracker.sv \
    dv/unit/mem/mem.vlt
	mkdir -p $(MEM_BUILD)/bias_tracker
	$(VERILATOR) $(MEM_VFLAGS) --Mdir $(MEM_BUILD)/bias_tracker --top-module tb_bias_tracker \
	  $(MEM_COMMON) $(MEM_BIAS) dv/unit/mem/tb_bias_tracker.sv

mem-bias-tracker: $(MEM_BUILD)/bias_tracker/Vtb_bias_tracker
	$< $(MEM_RUN) || { echo "TEST FAILED"; exit 1; }

$(MEM_BUILD)/host_agent/Vtb_host_agent: $(MEM_COMMON) $(MEM_ARB) rtl/core/ntw_host_agent.sv \
    rtl/assert/ntw_host_agent_sva.sv dv/unit/mem/tb_host_agent.sv dv/unit/mem/mem.vlt
	mkdir -p $(MEM_BUILD)/host_agent
	$(VERILATOR) $(MEM_VFLAGS) --Mdir $(MEM_BUILD)/host_agent --top-module tb_host_agent \
	  $(MEM_COMMON) $(MEM_ARB) rtl/core/ntw_host_agent.sv rtl/assert/ntw_host_agent_sva.sv \
	  dv/unit/mem/tb_host_agent.sv

mem-host-agent: $(MEM_BUILD)/host_agent/Vtb_host_agent
	$< $(MEM_RUN) || { echo "TEST FAILED"; exit 1; }
