# Nottoway-ACC build, lint and test entry points
BUILD ?= build
BUILDS := large small
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
export TMPDIR ?= /tmp

.PHONY: all lint elab test model synth pnr coverage formal mutants clean
all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/ntw_$*.f --top-module ntw_$*
	$(SLANG) -f rtl/ntw_$*.f --top ntw_$*

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -f rtl/ntw_$*.f --top ntw_$*; \
	  hierarchy -check -top ntw_$*; proc; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	@echo "elab ntw_$*: no latch, loop, undriven or multiply driven net"

TEST_JOBS ?= 2
# COVERAGE=1 runs the suite on line and branch coverage builds of their own, under build/cov
COVERAGE ?= 0
test:
	$(PYTHON) dv/run_tests.py --jobs $(TEST_JOBS) $(if $(filter 1,$(COVERAGE)),--coverage)

# line, branch and cover-point coverage of rtl/ from the last make test COVERAGE=1
coverage:
	$(PYTHON) dv/coverage/run.py

# unit and top-level test builds add their rules here
include $(wildcard dv/*/*.mk dv/unit/*/*.mk)

clean:
	rm -rf $(BUILD)

# deliberate one-line faults, each applied to a copy of the tree
MUTANT_UNITS ?= all
MUTANT_IDS ?=
MUTANT_JOBS ?= 4
mutants:
	$(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS)) \
	  --jobs $(MUTANT_JOBS)
