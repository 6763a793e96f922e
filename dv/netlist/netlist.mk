# gate-level tests of ntw_top at a reduced configuration, outside CI
NETLIST_BUILD := $(BUILD)/netlist
# ntw_netlist_top holds the configuration, because the flow cannot pass a
# struct literal as a parameter
NETLIST_TOP := ntw_netlist_top
NETLIST_FLOW_ARGS := NTW_TOP_FILE=$(abspath dv/netlist/$(NETLIST_TOP).sv) \
  VERILOG_FILES="$(abspath rtl/ntw_pkg.sv dv/netlist/ntw_netlist_pkg.sv dv/netlist/$(NETLIST_TOP).sv)"
NETLIST_MAPPED = $(call ntw_results,$(NETLIST_TOP),,netlist)/1_2_yosys.v
NETLIST_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
NETLIST_MACROS = $(wildcard dv/syn/fake*.sv)
NETLIST_MACRO_LIBS = $(foreach macro,$(basename $(notdir $(NETLIST_MACROS))),\
  $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
NETLIST_BENCH = rtl/ntw_pkg.sv dv/netlist/ntw_netlist_pkg.sv dv/top/ntw_tb_pkg.sv dv/top/ntw_tb_axi_mem.sv \
  dv/top/ntw_tb_host.sv dv/netlist/ntw_netlist_tb.sv
NETLIST_VFLAGS = --binary --timing -Wno-fatal -Wno-lint -Wno-style --top-module ntw_netlist_tb \
  -Idv/top -o Vntw_netlist_tb
NETLIST_SEED ?= 1
# set count of the RTL bench; the netlist, its vectors and replay stay at 4 sets
NETLIST_SETS ?= 4
NETLIST_RTL_BUILD = $(NETLIST_BUILD)/rtl$(if $(filter 4,$(NETLIST_SETS)),,_sets$(NETLIST_SETS))
NETLIST_REQUESTS ?= 24
NETLIST_BUILD_JOBS ?= 2
NETLIST_REPLAY = $(abspath $(NETLIST_BUILD))/replay
# The Icarus compile of the 4-set netlist with the platform's cell models
# needs more than 5 GB, so by default every cell is replaced in place by its
# Liberty function; NETLIST_CELL_MODELS=platform selects the platform's models
NETLIST_CELL_MODELS ?= liberty
NETLIST_SIM_SOURCES = $(if $(filter platform,$(NETLIST_CELL_MODELS)),\
  $(wildcard $(NETLIST_CELLS)/*RVT*.v) $(NETLIST_CELLS)/empty.v $(NETLIST_MAPPED),$(NETLIST_BUILD)/inline.v)
NETLIST_SIM_DEPENDS = $(if $(filter platform,$(NETLIST_CELL_MODELS)),,netlist-cells)

.PHONY: netlist netlist-synth netlist-flat netlist-reset netlist-test netlist-verilator \
  netlist-rtl netlist-rtl-build netlist-rtl-alias netlist-vectors netlist-cells

netlist: netlist-reset netlist-test

# the flow's synthesis step, with the macros of syn/config.mk
netlist-synth:
	$(call ntw_flow,$(NETLIST_TOP),,$(NETLIST_FLOW_ARGS) clean_synth,netlist)
	$(call ntw_flow,$(NETLIST_TOP),,$(NETLIST_FLOW_ARGS) synth,netlist)

# Verilator does not read Liberty, so the cells become Yosys logic and the
# netlist is flattened; the macros stay black boxes for the models in dv/syn
netlist-flat:
	test -f $(NETLIST_MAPPED) || { echo "missing: $(NETLIST_MAPPED), run make netlist-synth"; exit 1; }
	mkdir -p $(NETLIST_BUILD)
	$(YOSYS) -q -l $(NETLIST_BUILD)/flat.log -p "$(foreach lib,$(NETLIST_LIBS),read_liberty -ignore_miss_func $(lib);) \
	  $(foreach lib,$(NETLIST_MACRO_LIBS),read_liberty -lib $(lib);) read_verilog $(NETLIST_MAPPED); \
	  hierarchy -check -top $(NETLIST_TOP); flatten; opt_clean; write_verilog -noattr $(NETLIST_BUILD)/flat.v"

# models of the netlist's cells from their Liberty functions, each compared in
# Icarus with the platform's model of the cell
netlist-cells:
	test -f $(NETLIST_MAPPED) || { echo "missing: $(NETLIST_MAPPED), run make netlist-synth"; exit 1; }
	mkdir -p $(NETLIST_BUILD)
	python3 dv/netlist/ntw_netlist_cells.py --bench $(NETLIST_BUILD)/cells_tb.sv \
	  --inline $(NETLIST_BUILD)/inline.v $(NETLIST_BUILD)/cells.v $(NETLIST_MAPPED) $(NETLIST_LIBS)
	iverilog -g2012 -o $(NETLIST_BUILD)/cells.vvp -s ntw_netlist_cells_tb \
	  $(wildcard $(NETLIST_CELLS)/*RVT*.v) $(NETLIST_BUILD)/cells_tb.sv
	vvp -n $(NETLIST_BUILD)/cells.vvp | tee $(NETLIST_BUILD)/cells.log
	grep -q "^CELLS PASSED" $(NETLIST_BUILD)/cells.log

# from X in Icarus
netlist-reset: $(NETLIST_SIM_DEPENDS)
	test -f $(NETLIST_MAPPED) || { echo "missing: $(NETLIST_MAPPED), run make netlist-synth"; exit 1; }
	mkdir -p $(NETLIST_BUILD)
	iverilog -g2012 -o $(NETLIST_BUILD)/reset.vvp -s ntw_netlist_reset_tb \
	  $(NETLIST_SIM_SOURCES) $(NETLIST_MACROS) dv/netlist/ntw_netlist_reset_tb.sv
	vvp -n $(NETLIST_BUILD)/reset.vvp | tee $(NETLIST_BUILD)/reset.log
	grep -q "^RESET PASSED" $(NETLIST_BUILD)/reset.log

# The RTL run writes the inputs and outputs of every cycle and the reference
# model's responses, and Icarus replays the inputs on the netlist with the cell
# models, because Verilator needs more than 10 GB for the flattened netlist
netlist-vectors: $(NETLIST_RTL_BUILD)/Vntw_netlist_tb
	test "$(NETLIST_SETS)" = 4 || { echo "netlist-vectors: the netlist has 4 sets"; exit 1; }
	$(NETLIST_BUILD)/rtl/Vntw_netlist_tb +seed=$(NETLIST_SEED) +requests=$(NETLIST_REQUESTS) \
	  +vectors=$(NETLIST_REPLAY) | tee $(NETLIST_BUILD)/vectors.log
	grep -q "^TEST PASSED" $(NETLIST_BUILD)/vectors.log

netlist-test: netlist-vectors $(NETLIST_SIM_DEPENDS)
	test -f $(NETLIST_MAPPED) || { echo "missing: $(NETLIST_MAPPED), run make netlist-synth"; exit 1; }
	iverilog -g2012 -o $(NETLIST_BUILD)/replay.vvp -s ntw_netlist_replay_tb -I$(NETLIST_BUILD) \
	  -DNTW_REPLAY_VEC='"$(NETLIST_REPLAY).vec"' -DNTW_REPLAY_RSP='"$(NETLIST_REPLAY).rsp"' \
	  $(NETLIST_SIM_SOURCES) $(NETLIST_MACROS) dv/netlist/ntw_netlist_replay_tb.sv
	vvp -n $(NETLIST_BUILD)/replay.vvp | tee $(NETLIST_BUILD)/replay.log
	grep -q "^REPLAY PASSED" $(NETLIST_BUILD)/replay.log

# the same test in Verilator on the flattened netlist
netlist-verilator: netlist-flat
	$(VERILATOR) $(NETLIST_VFLAGS) --build-jobs $(NETLIST_BUILD_JOBS) -Mdir $(NETLIST_BUILD)/test \
	  $(NETLIST_MACROS) $(NETLIST_BUILD)/flat.v $(NETLIST_BENCH) > $(NETLIST_BUILD)/test_build.log 2>&1 \
	  || { tail -40 $(NETLIST_BUILD)/test_build.log; exit 1; }
	$(NETLIST_BUILD)/test/Vntw_netlist_tb +seed=$(NETLIST_SEED) | tee $(NETLIST_BUILD)/test.log
	grep -q "^TEST PASSED" $(NETLIST_BUILD)/test.log

# the same testbench on the RTL at the same configuration
$(NETLIST_RTL_BUILD)/Vntw_netlist_tb: $(shell cat rtl/ntw.f) $(NETLIST_BENCH) dv/netlist/$(NETLIST_TOP).sv
	mkdir -p $(NETLIST_BUILD)
	$(VERILATOR) $(NETLIST_VFLAGS) -DNTW_ASAP7_MACROS -DNTW_NETLIST_SETS=$(NETLIST_SETS) -Mdir $(NETLIST_RTL_BUILD) -f rtl/ntw.f \
	  $(NETLIST_MACROS) dv/netlist/$(NETLIST_TOP).sv $(filter-out rtl/ntw_pkg.sv,$(NETLIST_BENCH)) > $(NETLIST_RTL_BUILD)_build.log 2>&1 \
	  || { tail -40 $(NETLIST_RTL_BUILD)_build.log; exit 1; }

netlist-rtl-build: $(NETLIST_RTL_BUILD)/Vntw_netlist_tb

netlist-rtl: $(NETLIST_RTL_BUILD)/Vntw_netlist_tb
	$(NETLIST_RTL_BUILD)/Vntw_netlist_tb +seed=$(NETLIST_SEED) +requests=$(NETLIST_REQUESTS) | tee $(NETLIST_RTL_BUILD).log
	grep -q "^TEST PASSED" $(NETLIST_RTL_BUILD).log

# lines of one set index that differ only in the set index bits above the set count
netlist-rtl-alias: $(NETLIST_RTL_BUILD)/Vntw_netlist_tb
	$(NETLIST_RTL_BUILD)/Vntw_netlist_tb +seed=$(NETLIST_SEED) +requests=$(NETLIST_REQUESTS) +alias \
	  | tee $(NETLIST_RTL_BUILD)_alias.log
	grep -q "^TEST PASSED" $(NETLIST_RTL_BUILD)_alias.log
