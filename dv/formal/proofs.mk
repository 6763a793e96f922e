# unit proofs at the formal configuration; every task prints its status, depth and run time
PROOF_BUILD := $(BUILD)/formal
PROOF_TIMEOUT ?= 600
SBY ?= sby

.PHONY: formal-router formal-replay formal-mshr formal-sva-router formal-sva-mshr
formal: formal-router formal-replay formal-mshr formal-sva-router formal-sva-mshr

# the bank ownership checker alone in simulation, through the grant and snoop orders of the
# host rules; it runs here rather than in make test because it contains no design code, so a
# coverage run of it would have no points to count
formal: bank-ownership

# unit folder, sby file, tasks
define proof_run
	mkdir -p $(PROOF_BUILD)/$(1)
	@status=0; \
	for task in $(3); do \
	  start=$$(date +%s); \
	  run=$(PROOF_BUILD)/$(1)/$(basename $(2))_$$task; \
	  (cd dv/formal/$(1) && timeout $(PROOF_TIMEOUT) $(SBY) -f \
	    -d $(abspath $(PROOF_BUILD))/$(1)/$(basename $(2))_$$task $(2) $$task) > $$run.log 2>&1; \
	  result=$$(head -n 1 $$run/status 2>/dev/null | cut -d' ' -f1); \
	  depth=$$(sed -n "s/^$$task: depth //p" dv/formal/$(1)/$(2)); \
	  if [ -z "$$depth" ]; then depth=unbounded; \
	  elif grep -q "^$$task: mode prove" dv/formal/$(1)/$(2); then depth="unbounded, k-induction $$depth"; fi; \
	  echo "formal $(basename $(2)) $$task: $${result:-NO STATUS} (depth $$depth, $$(( $$(date +%s) - start )) s)"; \
	  if [ "$$result" != "PASS" ]; then status=1; fi; \
	done; \
	exit $$status
endef

# k-induction with the checker's invariants on token places; the cover task reaches the longest
# wait and an ordered pair
formal-router:
	$(call proof_run,router,router.sby,prove cover)

formal-replay:
	$(call proof_run,mshr,replay.sby,bmc prove)

# the cover tasks show that both mshrs fill, park, replay, re-arm and free, and that snoops park
# and wait, within their depth
formal-mshr:
	$(call proof_run,mshr,mshr.sby,cover bmc prove snoop_cover snoop_bmc)

# the same router properties as concurrent assertions, in the router testbench of both builds
SVA_ROUTER_SOURCES := rtl/ntw_pkg.sv rtl/common/ntw_fifo.sv rtl/common/ntw_rr_arb.sv rtl/common/ntw_ram_1r1w.sv \
  rtl/assert/ntw_fifo_sva.sv rtl/assert/ntw_rr_arb_sva.sv rtl/core/ntw_bank_queue.sv \
  rtl/core/ntw_bank_router.sv rtl/assert/ntw_bank_queue_sva.sv rtl/assert/ntw_bank_router_sva.sv \
  rtl/assert/ntw_bank_router_formal_sva.sv dv/unit/front/tb_router.sv
SVA_ROUTER_FLAGS := --binary --build-jobs 2 --unroll-count 4 --timescale 1ns/1ps --assert --timing \
  -Wall -Wno-SYNCASYNCNET --x-initial unique --x-assign unique rtl/lint.vlt --top-module tb_router

formal-sva-router:
	mkdir -p $(PROOF_BUILD)/sva
	@status=0; \
	for small in 0 1; do \
	  dir=$(PROOF_BUILD)/sva/router_$$small; \
	  if $(VERILATOR) $(SVA_ROUTER_FLAGS) -GSmall=$$small -Mdir $$dir -o Vtb $(SVA_ROUTER_SOURCES) \
	       > $$dir.build.log 2>&1 && \
	     $$dir/Vtb +verilator+rand+reset+2 +verilator+seed+7 > $$dir.log 2>&1 && \
	     grep -q "TEST PASSED" $$dir.log; then result=PASS; else result=FAIL; status=1; fi; \
	  echo "formal sva router small=$$small: $$result"; \
	done; \
	exit $$status

# the mshr, replay buffer and bank properties as concurrent assertions, in the bank testbench,
# with line operations, range walks and held lines in the last three tests
SVA_BANK_DIR := $(PROOF_BUILD)/sva/bank
SVA_BANK_TESTS := one_set snoops_one_set atomics_snoops maintenance maintenance_snoops flush_race

SVA_BANK_FORMAL := rtl/assert/ntw_mshr_formal_sva.sv rtl/assert/ntw_mshr_replay_formal_sva.sv \
  rtl/assert/ntw_bank_formal_sva.sv rtl/assert/ntw_bank_progress_formal_sva.sv

$(SVA_BANK_DIR)/Vtb_bank: $(BANK_RTL) $(BANK_SVA) $(SVA_BANK_FORMAL) dv/unit/bank/tb_bank.sv
	mkdir -p $(SVA_BANK_DIR)
	$(VERILATOR) $(BANK_VFLAGS) --Mdir $(SVA_BANK_DIR) --top-module tb_bank $(BANK_RTL) $(BANK_SVA) \
	  $(SVA_BANK_FORMAL) dv/unit/bank/tb_bank.sv > $(SVA_BANK_DIR).build.log 2>&1 \
	  || { tail -20 $(SVA_BANK_DIR).build.log; exit 1; }

formal-sva-mshr: $(SVA_BANK_DIR)/Vtb_bank
	@status=0; \
	for test in $(SVA_BANK_TESTS); do \
	  case $$test in \
	    one_set) args="$(BANK_ARGS_one_set)";; \
	    snoops_one_set) args="$(BANK_ARGS_snoops_one_set)";; \
	    atomics_snoops) args="$(BANK_ARGS_atomics_snoops)";; \
	    maintenance) args="$(BANK_ARGS_maintenance)";; \
	    maintenance_snoops) args="$(BANK_ARGS_maintenance_snoops)";; \
	    flush_race) args="$(BANK_ARGS_flush_race)";; \
	  esac; \
	  if $(SVA_BANK_DIR)/Vtb_bank $(BANK_RUN) $$args > $(SVA_BANK_DIR).$$test.log 2>&1 && \
	     grep -q "TEST PASSED" $(SVA_BANK_DIR).$$test.log; then result=PASS; else result=FAIL; status=1; fi; \
	  echo "formal sva mshr bank $$test: $$result"; \
	done; \
	exit $$status
