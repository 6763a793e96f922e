# checkers sample the asynchronous reset in disable iff, which SYNCASYNCNET flags
FRONT_COMMON := rtl/ntw_pkg.sv rtl/common/ntw_fifo.sv rtl/common/ntw_rr_arb.sv \
  rtl/assert/ntw_fifo_sva.sv rtl/assert/ntw_rr_arb_sva.sv
FRONT_VFLAGS := --binary --build-jobs 2 --unroll-count 4 --timescale 1ns/1ps --assert --timing -Wall -Wno-SYNCASYNCNET \
  --x-initial unique --x-assign unique rtl/lint.vlt
FRONT_RUN := +verilator+rand+reset+2 +verilator+seed+7

FRONT_ROUTER := rtl/common/ntw_ram_1r1w.sv rtl/core/ntw_bank_queue.sv rtl/core/ntw_bank_router.sv \
  rtl/assert/ntw_bank_queue_sva.sv rtl/assert/ntw_bank_router_sva.sv
FRONT_CTRL := rtl/core/ntw_ctrl_log.sv rtl/core/ntw_ctrl_counters.sv rtl/core/ntw_ctrl.sv \
  rtl/assert/ntw_ctrl_sva.sv

# name, testbench, sources, extra flags
define front_test
$(BUILD)/front/$(1)/Vtb: $(FRONT_COMMON) $(3) dv/unit/front/$(2).sv dv/unit/front/front.mk
	mkdir -p $(BUILD)/front/$(1)
	$(VERILATOR) $(FRONT_VFLAGS) $(4) --top-module $(2) -Mdir $(BUILD)/front/$(1) -o Vtb \
	  $(FRONT_COMMON) $(3) dv/unit/front/$(2).sv >$(BUILD)/front/$(1).build.log 2>&1 \
	  || (cat $(BUILD)/front/$(1).build.log; exit 1)

front-$(1): $(BUILD)/front/$(1)/Vtb
	$(BUILD)/front/$(1)/Vtb $(FRONT_RUN)
endef

FRONT_PORT := rtl/common/ntw_rr_arb_reg.sv rtl/core/ntw_req_port.sv rtl/assert/ntw_rr_arb_reg_sva.sv \
  rtl/assert/ntw_req_port_sva.sv

$(eval $(call front_test,req_port,tb_req_port,$(FRONT_PORT),))
$(eval $(call front_test,router_large,tb_router,$(FRONT_ROUTER),-GSmall=0))
$(eval $(call front_test,router_small,tb_router,$(FRONT_ROUTER),-GSmall=1))
$(eval $(call front_test,ctrl,tb_ctrl,$(FRONT_CTRL),))
