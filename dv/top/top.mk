# top-level testbench, one verilator build per configuration
# pure helpers carry no_inline_task and each test has its own initial block, because
# inlining every test into one coroutine gives a C++ function too large to compile
TOP_BUILD_JOBS ?= 2
TOP_BUILD_JOBS_large ?= $(TOP_BUILD_JOBS)
TOP_BUILD_JOBS_small ?= $(TOP_BUILD_JOBS)
TOP_BUILD_JOBS_models ?= $(TOP_BUILD_JOBS)
TOP_SOURCES := dv/top/ntw_tb_pkg.sv dv/checkers/ntw_top_checker.sv dv/top/ntw_tb_axi_mem.sv \
  dv/top/ntw_tb_host.sv dv/top/ntw_tb.sv
TOP_DEPENDS := $(TOP_SOURCES) dv/top/ntw_tb_tests.svh dv/top/top.mk $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv)
TOP_DEPENDS += dv/top/ntw_tb_tests_maint.svh
TOP_DEPENDS += dv/top/ntw_tb_tests_chain.svh
TOP_DEPENDS += dv/top/ntw_tb_tests_flip.svh
TOP_DEPENDS += dv/top/ntw_tb_tests_flip_acquire.svh
TOP_DEPENDS += dv/top/ntw_tb_tests_flip_commit.svh
TOP_DEPENDS += dv/top/ntw_tb_tests_flip_limits.svh
TOP_DEPENDS += dv/top/ntw_tb_tests_hot.svh
# Verilator joins the C++ files into one unit per build job by default. The unit holding the
# testbench compiled for twice as long as the others and alone set the end of the large build,
# so the files go into 32 smaller units, which spread the testbench over the jobs.
TOP_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module ntw_tb -Idv/top --output-groups 32 --unroll-count 8 --output-split-cfuncs 3000 -o Vntw_tb
TOP_RUN_FLAGS := +verilator+rand+reset+2

.PHONY: top-build top-build-large top-build-small top-test top-selftest

top-build: top-build-large top-build-small

top-build-%: $(BUILD)/top_%/Vntw_tb
	@true

$(BUILD)/top_large/Vntw_tb: $(TOP_DEPENDS)
	$(VERILATOR) $(TOP_VFLAGS) --build-jobs $(TOP_BUILD_JOBS_large) -Mdir $(BUILD)/top_large -f rtl/ntw_large.f $(TOP_SOURCES) > $(BUILD)/top_large.log 2>&1 || (tail -40 $(BUILD)/top_large.log; false)

$(BUILD)/top_small/Vntw_tb: $(TOP_DEPENDS)
	$(VERILATOR) $(TOP_VFLAGS) --build-jobs $(TOP_BUILD_JOBS_small) -DNTW_SMALL -Mdir $(BUILD)/top_small -f rtl/ntw_small.f $(TOP_SOURCES) > $(BUILD)/top_small.log 2>&1 || (tail -40 $(BUILD)/top_small.log; false)

top-test:
	$(PYTHON) dv/run_tests.py --filter top_

top-selftest: $(BUILD)/top_large/Vntw_tb
	$(BUILD)/top_large/Vntw_tb +test=selftest +seed=1 $(TOP_RUN_FLAGS)

# the models on their own, without the block
$(BUILD)/top_models/Vntw_tb: $(TOP_DEPENDS)
	$(VERILATOR) $(TOP_VFLAGS) --build-jobs $(TOP_BUILD_JOBS_models) -DNTW_MODELS_ONLY -Mdir $(BUILD)/top_models rtl/ntw_pkg.sv $(filter-out dv/checkers/%,$(TOP_SOURCES)) > $(BUILD)/top_models.log 2>&1 || (tail -40 $(BUILD)/top_models.log; false)
