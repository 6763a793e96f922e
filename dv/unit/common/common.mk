# checkers sample the asynchronous reset in disable iff, which SYNCASYNCNET flags
COMMON_SOURCES := rtl/ntw_pkg.sv rtl/common/ntw_fifo.sv rtl/common/ntw_rr_arb.sv \
  rtl/common/ntw_secded_enc.sv rtl/common/ntw_secded_dec.sv \
  rtl/assert/ntw_fifo_sva.sv rtl/assert/ntw_rr_arb_sva.sv dv/unit/common/tb_common.sv

$(BUILD)/common/Vtb_common: $(COMMON_SOURCES)
	mkdir -p $(BUILD)/common
	$(VERILATOR) --binary --assert --timing -Wall -Wno-UNUSEDPARAM -Wno-DECLFILENAME -Wno-SYNCASYNCNET \
	  --x-initial unique --x-assign unique --timescale 1ns/1ps --top-module tb_common \
	  -Mdir $(BUILD)/common -o Vtb_common $(COMMON_SOURCES) >$(BUILD)/common.build.log 2>&1 \
	  || (cat $(BUILD)/common.build.log; exit 1)

common-test: $(BUILD)/common/Vtb_common
	$(BUILD)/common/Vtb_common +verilator+rand+reset+2 +verilator+seed+1
