NTW_SYNTH_TOP ?= ntw_large
NTW_PNR_UNITS ?= ntw_combine ntw_atomic_alu

# reduced sizes for layout, as parameter name value pairs; ntw_combine is past
# 40,000 cells at full width
NTW_PNR_PARAMS_ntw_combine ?= Width 16

NTW_NUM_CORES ?= 2
NTW_SYN_BUILD = $(BUILD)/syn
NTW_EMPTY :=
NTW_SPACE := $(NTW_EMPTY) $(NTW_EMPTY)

# flow invocation for top $(1), parameters $(2) and flow target $(3)
define ntw_flow
test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
  || { echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1; }
mkdir -p $(NTW_SYN_BUILD)/$(1)
cd $(NTW_SYN_BUILD)/$(1) && TMPDIR=/tmp $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(NTW_SYN_BUILD)/$(1)) \
  FLOW_VARIANT=$(call ntw_variant,$(2)) \
  NTW_TOP=$(1) \
  NTW_PARAMS="$(strip $(2))" \
  NUM_CORES=$(NTW_NUM_CORES) \
  $(3)
endef

ntw_variant = $(if $(strip $(1)),$(subst :,_,$(subst $(NTW_SPACE),_,$(strip $(1)))),base)
ntw_reports = $(NTW_SYN_BUILD)/$(1)/reports/asap7/$(1)/$(call ntw_variant,$(2))

# summary check of top $(1), parameters $(2), stage $(3)
#
# Every figure must be present and numeric, every slack at least 0 and
# finite, and the summary complete. An unknown line fails the check too.
define ntw_check
awk -v stage=$(3) ' \
  BEGIN { need["setup_slack_WC"]; need["hold_slack_WC"]; need["setup_slack_BC"]; \
          need["hold_slack_BC"]; need["cells"]; need["macros"]; need["flops"]; \
          if (stage == "route") need["unrouted_nets"]; bad = 0 } \
  NF != 2 || $$2 !~ /^-?[0-9]+(\.[0-9]+)?$$/ { print "unparsed: " $$0; bad = 1; next } \
  $$1 == "complete" { complete = 1; next } \
  !($$1 in need) { print "unknown figure: " $$1; bad = 1; next } \
  { seen[$$1] = $$2; printf "  %-16s %s\n", $$1, $$2 } \
  $$1 ~ /slack/ && ($$2 < 0 || $$2 > 1e20) { print "failed: " $$1 " " $$2; bad = 1 } \
  $$1 == "unrouted_nets" && $$2 != 0 { print "failed: unrouted nets"; bad = 1 } \
  END { for (name in need) if (!(name in seen)) { print "missing: " name; bad = 1 } \
        if (!complete) { print "summary incomplete"; bad = 1 } \
        exit bad }' $(call ntw_reports,$(1),$(2))/ntw_$(3).rpt
endef

.PHONY: syn-ram-check

synth: synth-$(NTW_SYNTH_TOP)

# Modules loaded from the library folders are not dependencies of the flow's
# synthesis step, so every run starts from a clean result.
synth-%:
	rm -f $(call ntw_reports,$*,)/ntw_synth.rpt
	$(call ntw_flow,$*,,clean_synth)
	$(call ntw_flow,$*,,synth)
	$(call ntw_flow,$*,,run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=ntw_synth NTW_STAGE=synth)
	@echo "synth $*:"
	@$(call ntw_check,$*,,synth)
	@echo "synth $*: timing met at 3.125 ns"

pnr: $(addprefix pnr-,$(NTW_PNR_UNITS))

pnr-%:
	rm -f $(call ntw_reports,$*,$(NTW_PNR_PARAMS_$*))/ntw_route.rpt
	$(call ntw_flow,$*,$(NTW_PNR_PARAMS_$*),clean_all)
	$(call ntw_flow,$*,$(NTW_PNR_PARAMS_$*),route)
	$(call ntw_flow,$*,$(NTW_PNR_PARAMS_$*),run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=ntw_route NTW_STAGE=route)
	@echo "pnr $*:"
	@$(call ntw_check,$*,$(NTW_PNR_PARAMS_$*),route)
	@test -f $(call ntw_reports,$*,$(NTW_PNR_PARAMS_$*))/5_route_drc.rpt \
	  || { echo "missing: router DRC report"; exit 1; }
	@violations=$$(grep -c "violation type" $(call ntw_reports,$*,$(NTW_PNR_PARAMS_$*))/5_route_drc.rpt); \
	  echo "  drc_violations   $$violations"; \
	  test "$$violations" -eq 0 || { echo "failed: router DRC violations"; exit 1; }
	@echo "pnr $*: routed, no DRC violation, timing met at both corners"

# tiled macro wrappers against a reference, with the macro models in dv/syn
NTW_RAM_SOURCES = $(wildcard dv/syn/fake*.sv) rtl/common/ntw_ram_1p.sv \
  rtl/common/ntw_ram_1r1w.sv dv/syn/tb_ram_macros.sv

syn-ram-check:
	mkdir -p $(NTW_SYN_BUILD)/ram
	$(VERILATOR) --binary --timing -Wall -Wno-fatal --top-module tb_ram_macros \
	  -Mdir $(NTW_SYN_BUILD)/ram/macros +define+NTW_ASAP7_MACROS $(NTW_RAM_SOURCES)
	$(NTW_SYN_BUILD)/ram/macros/Vtb_ram_macros
