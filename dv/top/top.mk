# top-level testbench, one verilator build per configuration
# pure helpers carry no_inline_task and each test has its own initial block, because
# inlining every test into one coroutine gives a C++ function too large to compile
TOP_BUILD_JOBS ?= 2
TOP_BUILD_JOBS_large ?= $(TOP_BUILD_JOBS)
TOP_BUILD_JOBS_small ?= $(TOP_BUILD_JOBS)
TOP_BUILD_JOBS_models ?= $(TOP_BUILD_JOBS)
TOP_SOURCES := dv/top/ntw_tb_pkg.sv dv/checkers/ntw_top_checker.sv dv/top/ntw_tb_axi_mem.sv \
  dv/top/ntw_tb_host.sv dv/top/ntw_tb.sv
# the proof checkers, bound into their units as concurrent assertions
TOP_FORMAL_SVA := rtl/assert/ntw_bank_router_formal_sva.sv rtl/assert/ntw_mshr_formal_sva.sv \
  rtl/assert/ntw_mshr_replay_formal_sva.sv rtl/assert/ntw_bank_formal_sva.sv \
  rtl/assert/ntw_bank_progress_formal_sva.sv rtl/assert/ntw_combine_sva.sv
TOP_DEPENDS := $(TOP_SOURCES) $(TOP_FORMAL_SVA) $(wildcard dv/top/*.svh) dv/top/top.mk $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv)
# Verilator joins the C++ files into one unit per build job by default. The unit holding the
# testbench compiled for twice as long as the others and alone set the end of the large build,
# so the files go into 32 smaller units, which spread the testbench over the jobs.
TOP_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module ntw_tb -Idv/top --output-groups 32 --unroll-count 8 --output-split-cfuncs 3000 -o Vntw_tb
TOP_RUN_FLAGS := +verilator+rand+reset+2

.PHONY: top-build top-build-large top-build-small top-test top-selftest seeds

top-build: top-build-large top-build-small

top-build-%: $(BUILD)/top_%/Vntw_tb
	@true

$(BUILD)/top_large/Vntw_tb: $(TOP_DEPENDS)
	$(VERILATOR) $(TOP_VFLAGS) --build-jobs $(TOP_BUILD_JOBS_large) -Mdir $(BUILD)/top_large -f rtl/ntw_large.f $(TOP_FORMAL_SVA) $(TOP_SOURCES) > $(BUILD)/top_large.log 2>&1 || (tail -40 $(BUILD)/top_large.log; false)

$(BUILD)/top_small/Vntw_tb: $(TOP_DEPENDS)
	$(VERILATOR) $(TOP_VFLAGS) --build-jobs $(TOP_BUILD_JOBS_small) -DNTW_SMALL -Mdir $(BUILD)/top_small -f rtl/ntw_small.f $(TOP_FORMAL_SVA) $(TOP_SOURCES) > $(BUILD)/top_small.log 2>&1 || (tail -40 $(BUILD)/top_small.log; false)

top-test:
	$(PYTHON) dv/run_tests.py --filter top_

top-selftest: $(BUILD)/top_large/Vntw_tb
	$(BUILD)/top_large/Vntw_tb +test=selftest +seed=1 $(TOP_RUN_FLAGS)

# the models on their own, without the block
$(BUILD)/top_models/Vntw_tb: $(TOP_DEPENDS)
	$(VERILATOR) $(TOP_VFLAGS) --build-jobs $(TOP_BUILD_JOBS_models) -DNTW_MODELS_ONLY -Mdir $(BUILD)/top_models rtl/ntw_pkg.sv $(filter-out dv/checkers/%,$(TOP_SOURCES)) > $(BUILD)/top_models.log 2>&1 || (tail -40 $(BUILD)/top_models.log; false)

# seed sweep before a release, outside CI: every run prints one line, and the target fails when
# any run fails, times out or leaves no result
SEED_TESTS ?= maint_traffic hot_range_race random backpressure
SEED_LIST ?= 211 223 227 229 233 239 241 251 257 263 269 271 277 281 283 293 307 311 313 317
SEED_BUILDS ?= small large
SEED_JOBS ?= 2
SEED_TIMEOUT ?= 5400
SEED_DIR ?= $(BUILD)/seeds
SEED_RUN_FLAGS ?=

.PHONY: seeds-coverage seeds-reset

seeds: $(foreach build,$(SEED_BUILDS),$(BUILD)/top_$(build)/Vntw_tb)
	@mkdir -p $(SEED_DIR)
	@rm -f $(SEED_DIR)/runs.txt
	@for build in $(SEED_BUILDS); do for test in $(SEED_TESTS); do for seed in $(SEED_LIST); do \
	  echo $$build $$test $$seed; done; done; done | \
	  xargs -P $(SEED_JOBS) -n 3 sh -c 'log=$(SEED_DIR)/top_$$0_$$1_$$2.log; \
	    if timeout $(SEED_TIMEOUT) $(BUILD)/top_$$0/Vntw_tb +test=$$1 +seed=$$2 +verilator+seed+$$2 \
	      $(TOP_RUN_FLAGS) $(SEED_RUN_FLAGS) > $$log 2>&1 && grep -qx "TEST PASSED" $$log; \
	    then echo "PASS top_$$0_$$1 seed $$2"; \
	    else echo "FAIL top_$$0_$$1 seed $$2: $$(grep -m1 -E "ERROR|Error|error|fatal|watchdog" $$log | cut -c1-160) ($$log)"; fi' | \
	  tee $(SEED_DIR)/runs.txt
	@passed=$$(grep -c '^PASS' $(SEED_DIR)/runs.txt); failed=$$(grep -c '^FAIL' $(SEED_DIR)/runs.txt); \
	  expected=$$(( $(words $(SEED_BUILDS)) * $(words $(SEED_TESTS)) * $(words $(SEED_LIST)) )); \
	  echo "$$passed passed, $$failed failed"; \
	  if [ $$(( passed + failed )) -ne $$expected ]; then echo "$$(( expected - passed - failed )) runs left no result"; exit 1; fi; \
	  test $$failed -eq 0

# the same sweep on the coverage builds of make test COVERAGE=1, each run writing its own
# coverage file
SEED_COVER_SOURCES := dv/coverage/ntw_bank_cover.sv dv/coverage/ntw_devmem_cover.sv \
  dv/coverage/ntw_bias_cover.sv dv/coverage/ntw_top_cover.sv

seeds-coverage:
	NTW_COVER_SOURCES="$(SEED_COVER_SOURCES)" $(MAKE) seeds BUILD=$(BUILD)/cov/build \
	  VERILATOR=$(CURDIR)/dv/coverage/verilator_cov.sh SEED_DIR=$(BUILD)/seeds_coverage \
	  SEED_RUN_FLAGS='+verilator+coverage+file+$(BUILD)/seeds_coverage/top_$$$$0_$$$$1_$$$$2.dat'

# reset under traffic on both builds, plain and coverage, with every checker bound
SEED_RESET_LIST := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20

seeds-reset:
	@status=0; \
	  $(MAKE) seeds SEED_TESTS=reset_traffic SEED_LIST="$(SEED_RESET_LIST)" \
	    SEED_DIR=$(BUILD)/seeds_reset || status=1; \
	  $(MAKE) seeds-coverage SEED_TESTS=reset_traffic SEED_LIST="$(SEED_RESET_LIST)" || status=1; \
	  exit $$status
