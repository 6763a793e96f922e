NTW_SYNTH_TOP ?= ntw_large
NTW_PNR_UNITS ?= ntw_atomic_alu ntw_combine ntw_small@ntw_ctrl ntw_large@ntw_devmem_port \
  ntw_small@ntw_req_port ntw_large@ntw_req_port ntw_small@ntw_tag_pipe ntw_bank_router \
  ntw_host_agent

# reduced sizes for layout, as parameter name value pairs
#
# A unit past 40,000 cells in both builds is laid out at a reduced
# configuration of its own RTL, which keeps every structure of the unit at
# fewer ports, banks, ways and entries. The configurations are constants of
# syn/ntw_pnr_pkg.sv, which the flow reads beside the RTL, and a run passes
# only the constant's name, because the flow quotes its parameters through
# bash and loses an assignment pattern on the way.
# The control block and the tag pipe take the small build, where they are
# under 40,000 cells.
#
# The ALU is laid out at its full width. The combining unit takes 4 inputs in
# place of 8, which keeps its prefix network and every map kind at 41,223
# cells, since at 8 inputs (94,829 cells) detailed routing outgrew 20 GB. The
# router takes 2 queue entries per bank as well, the least its queue supports.
NTW_PNR_CFG_REDUCED = ntw_pnr_pkg::CfgReduced
NTW_PNR_PARAMS_ntw_combine ?= Inputs 4
NTW_PNR_PARAMS_ntw_bank_router ?= Cfg ntw_pnr_pkg::CfgReducedQueue
NTW_PNR_PARAMS_ntw_host_agent ?= Cfg $(NTW_PNR_CFG_REDUCED)

# Units whose pins outnumber the places on the edge of a 40% die get a lower
# utilization, so that every pin fits at the default pin spacing of the
# placer. Their pins go on two horizontal and two vertical layers, which
# halves the edge they need, and the figure is the pin count over about
# twenty pins per micron of edge, with a tenth to spare. A wider die than the
# pins need costs the router memory for empty area.
NTW_PNR_PIN_LAYERS = IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7"
NTW_PNR_FLOW_ARGS_ntw_large@ntw_req_port ?= CORE_UTILIZATION=8 $(NTW_PNR_PIN_LAYERS)
NTW_PNR_FLOW_ARGS_ntw_small@ntw_req_port ?= CORE_UTILIZATION=10
NTW_PNR_FLOW_ARGS_ntw_large@ntw_devmem_port ?= CORE_UTILIZATION=8 $(NTW_PNR_PIN_LAYERS)
NTW_PNR_FLOW_ARGS_bank@ntw_bank_lookup ?= CORE_UTILIZATION=27 $(NTW_PNR_PIN_LAYERS)
NTW_PNR_FLOW_ARGS_bank@ntw_bank_data ?= $(NTW_PNR_PIN_LAYERS)
# The small tag pipe's hold repair to 40 ps left its set address to a tag macro
# 7.1 ps short at BC once routed, so its repair aims at 80 ps.
NTW_PNR_FLOW_ARGS_ntw_small@ntw_tag_pipe ?= HOLD_SLACK_MARGIN=80
NTW_PNR_FLOW_ARGS_tracker@ntw_bias_table ?= $(NTW_PNR_PIN_LAYERS)
NTW_PNR_FLOW_ARGS_tracker@ntw_bias_snoop_reads ?= $(NTW_PNR_PIN_LAYERS)


# units laid out part by part
#
# The bank and the bias tracker are past 40,000 cells even at the reduced
# configuration, so each is elaborated once at it and cut at its instances as
# in the bank's synthesis split, and every part is laid out alone as a run
# named split@part. The bank's tag pipe, combining unit and ALU are laid out
# alone above, at their own sizes. The glue logic of each split, outside its
# parts, is not laid out.
NTW_PNR_SPLITS ?= bank tracker
NTW_PNR_SPLIT_TOP_bank = ntw_bank
NTW_PNR_SPLIT_PARTS_bank = $(NTW_BANK_PARTS)
NTW_PNR_SPLIT_RUNS_bank = $(filter-out ntw_tag_pipe ntw_combine ntw_atomic_alu,$(NTW_BANK_PARTS))
NTW_PNR_SPLIT_TOP_tracker = ntw_bias_tracker
NTW_PNR_SPLIT_PARTS_tracker = ntw_bias_lookup ntw_bias_table ntw_bias_snoop_reads ntw_bias_walker
NTW_PNR_SPLIT_RUNS_tracker = $(NTW_PNR_SPLIT_PARTS_tracker)
NTW_PNR_RUNS = $(NTW_PNR_UNITS) \
  $(foreach split,$(NTW_PNR_SPLITS),$(addprefix $(split)@,$(NTW_PNR_SPLIT_RUNS_$(split))))

# full-size builds, synthesized unit by unit
#
# A unit run is named top or top.name.value, and the build's Cfg is added to
# its parameters. Identical instances share one run. Device memory manager 0
# holds the bias path and managers 1 to 3 differ from each other only in a
# constant bank offset, so manager 1 stands for all three.
NTW_SYNTH_BUILDS ?= ntw_large ntw_small
NTW_BLOCK_BUILDS ?= ntw_small ntw_large
NTW_SYNTH_UNITS = ntw_bank ntw_bank_router ntw_host_agent ntw_bias_tracker \
  ntw_devmem_port ntw_ctrl ntw_req_port
NTW_RUNS_ntw_large = $(NTW_SYNTH_UNITS) ntw_devmem_port.ManagerId.1
NTW_RUNS_ntw_small = $(NTW_SYNTH_UNITS)
NTW_CFG_ntw_large = CfgLarge
NTW_CFG_ntw_small = CfgSmall

# The write-back buffer of ntw_evict_wb (data_q, 12 x 512) is a bare array, not
# a RAM wrapper, and is inferred as a memory over the flow's 4,096-bit limit.
# The limit is raised for the bank so that the array maps to flops.
NTW_SYNTH_FLOW_ARGS_ntw_bank = SYNTH_MEMORY_MAX_BITS=8192

NTW_NUM_CORES ?= $(shell nproc)
# resident memory limit of every flow step, in KiB, applied by syn/mem_cap.sh
# as a memory cgroup; a cap on address space (ulimit -v) stopped threaded
# detailed routing long before its resident memory reached the limit
NTW_FLOW_MEMORY ?= 20000000
NTW_MEM_CAP = bash $(NTW_ROOT_DIR)/syn/mem_cap.sh $(NTW_FLOW_MEMORY)
NTW_ROOT_DIR := $(abspath .)
NTW_SYN_BUILD = $(BUILD)/syn
NTW_EMPTY :=
NTW_SPACE := $(NTW_EMPTY) $(NTW_EMPTY)

# flow invocation for top $(1), parameters $(2) and flow target $(3), with
# an optional variant name $(4) in place of the one made from the parameters
#
# The flow's steps are given as goals of one make call and must run in order,
# so the call takes -j1 whatever -j the outer make was given. Under make -j2
# the netlist step read 1_2_yosys.v before synthesis had written it.
define ntw_flow
test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
  || { echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1; }
mkdir -p $(NTW_SYN_BUILD)/$(1)
cd $(NTW_SYN_BUILD)/$(1) && $(NTW_MEM_CAP) TMPDIR=/tmp $(MAKE) --no-print-directory -j1 \
  -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(NTW_SYN_BUILD)/$(1)) \
  FLOW_VARIANT=$(or $(4),$(call ntw_variant,$(2))) \
  NTW_TOP=$(1) \
  NTW_PARAMS="$(strip $(2))" \
  NUM_CORES=$(NTW_NUM_CORES) \
  $(3)
endef

ntw_variant = $(if $(strip $(1)),$(subst :,_,$(subst $(NTW_SPACE),_,$(strip $(1)))),base)
ntw_reports = $(NTW_SYN_BUILD)/$(1)/reports/asap7/$(1)/$(or $(3),$(call ntw_variant,$(2)))
ntw_results = $(NTW_SYN_BUILD)/$(1)/results/asap7/$(1)/$(or $(3),$(call ntw_variant,$(2)))

# unit run stem build@run, split into its top and parameters
ntw_stem_build = $(word 1,$(subst @, ,$(1)))
ntw_stem_run = $(word 2,$(subst @, ,$(1)))
ntw_stem_top = $(word 1,$(subst ., ,$(call ntw_stem_run,$(1))))
ntw_stem_params = Cfg $(NTW_CFG_$(call ntw_stem_build,$(1))) \
  $(wordlist 2,9,$(subst ., ,$(call ntw_stem_run,$(1))))

# summary check of top $(1), parameters $(2), stage $(3), variant $(4), and
# $(5) part or bank for the parts and the glue of a split bank
#
# Every figure must be present and numeric, every slack at least 0 and
# finite, and the summary complete. An unknown line fails the check too, and
# so does a path report without setup paths, without a hold section with a
# path at each corner, or with a line that does not parse.
#
# A part's setup slack may be negative only while its register setup slack
# (every path that starts or ends at a register or macro) is met, so that the
# failing paths run from an input to an output. The check then prints them from
# the budget list, and the split run fails unless each meets the clock inside
# the bank (the glue's budget_slack figures).
define ntw_check
status=0; awk -v stage=$(3) -v mode=$(5) ' \
  BEGIN { need["setup_slack_WC"]; need["hold_slack_WC"]; need["setup_slack_BC"]; \
          need["hold_slack_BC"]; need["cells"]; need["macros"]; need["flops"]; \
          if (stage == "route") need["unrouted_nets"]; \
          if (mode == "part") { need["register_setup_slack_WC"]; need["register_setup_slack_BC"] } \
          bad = 0 } \
  NF != 2 || $$2 !~ /^-?[0-9]+(\.[0-9]+)?$$/ { print "unparsed: " $$0; bad = 1; next } \
  $$1 == "complete" { complete = 1; next } \
  $$1 == "unsized_worst_WC" { printf "  %-16s %s\n", $$1, $$2; next } \
  mode == "bank" && $$1 ~ /^budget_slack_[a-z0-9_]+_(WC|BC)$$/ { need[$$1] } \
  !($$1 in need) { print "unknown figure: " $$1; bad = 1; next } \
  { seen[$$1] = $$2; printf "  %-16s %s\n", $$1, $$2 } \
  mode == "part" && $$1 ~ /^setup_slack_/ && $$2 < 0 { budget[$$1] = $$2; next } \
  $$1 ~ /slack/ && ($$2 < 0 || $$2 > 1e20) { print "failed: " $$1 " " $$2; bad = 1 } \
  $$1 == "unrouted_nets" && $$2 != 0 { print "failed: unrouted nets"; bad = 1 } \
  END { for (name in need) if (!(name in seen)) { print "missing: " name; bad = 1 } \
        for (name in budget) { corner = substr(name, length("setup_slack_") + 1); \
          if (("register_" name) in seen && seen["register_" name] >= 0) \
            printf "  budget only      %s %s ps on input to output paths, timed in the bank\n", name, budget[name]; \
          else { print "failed: " name " " budget[name]; bad = 1 } } \
        if (!complete) { print "summary incomplete"; bad = 1 } \
        exit bad }' $(call ntw_reports,$(1),$(2),$(4))/ntw_$(3).rpt || status=1; \
awk 'NR == 1 { if ($$0 != "slack_ps levels startpoint endpoint") { print "unparsed path header: " $$0; bad = 1 } next } \
  $$0 == "corner hold_slack_ps levels startpoint endpoint" { if (hold) { print "second hold section"; bad = 1 } hold = 1; next } \
  !hold && (NF != 4 || $$1 !~ /^-?[0-9]+(\.[0-9]+)?$$/ || $$2 !~ /^[0-9]+$$/) { print "unparsed path: " $$0; bad = 1; next } \
  !hold { if (++setup == 1) printf "  worst path       %s to %s, %s ps\n", $$3, $$4, $$1; next } \
  NF != 5 || $$1 !~ /^(WC|BC)$$/ || $$2 !~ /^-?[0-9]+(\.[0-9]+)?$$/ || $$3 !~ /^[0-9]+$$/ { print "unparsed hold path: " $$0; bad = 1; next } \
  !($$1 in hold_worst) || $$2 < hold_worst[$$1] { hold_worst[$$1] = $$2; hold_route[$$1] = $$4 " to " $$5 } \
  END { if (setup < 1) { print "no path in the path report"; bad = 1 } \
        if (!hold) { print "no hold section in the path report"; bad = 1 } \
        split("WC BC", corners, " "); \
        for (i = 1; i <= 2; i++) if (!(corners[i] in hold_worst)) { if (hold) print "no hold path at " corners[i]; bad = 1 } \
          else printf "  worst hold %s    %s, %s ps\n", corners[i], hold_route[corners[i]], hold_worst[corners[i]]; \
        exit bad }' \
  $(call ntw_reports,$(1),$(2),$(4))/ntw_$(3)_paths.rpt || status=1; \
$(if $(filter part,$(5)),$(call ntw_budget_check,$(call ntw_reports,$(1),$(2),$(4)))) \
exit $$status
endef

# budget list of a part in report folder $(1): every line parses, every
# slack is negative, and a corner with a negative setup slack has a line
define ntw_budget_check
awk -v summary=$(1)/ntw_synth.rpt ' \
  BEGIN { while ((getline line < summary) > 0) { split(line, field, " "); \
            if (field[1] ~ /^setup_slack_(WC|BC)$$/ && field[2] < 0) failing[substr(field[1], 13)] = 1 } } \
  NR == 1 { if ($$0 != "corner slack_ps startpoint endpoint") { print "unparsed budget header: " $$0; bad = 1 } next } \
  NF != 4 || $$1 !~ /^(WC|BC)$$/ || $$2 !~ /^-?[0-9]+(\.[0-9]+)?$$/ || $$2 > 0 { print "unparsed budget line: " $$0; bad = 1; next } \
  !($$1 in worst) || $$2 < worst[$$1] { worst[$$1] = $$2; route[$$1] = $$3 " to " $$4 } \
  { count[$$1]++ } \
  END { if (NR < 1) { print "no budget list"; bad = 1 } \
        for (corner in worst) printf "  budget paths     %d at %s, worst %s, %s ps\n", count[corner], corner, route[corner], worst[corner]; \
        for (corner in failing) if (!(corner in worst)) { print "no budget line for " corner; bad = 1 } \
        exit bad }' $(1)/ntw_synth_budget.rpt || status=1;
endef

.PHONY: syn-ram-check

synth: $(addprefix syn-build-,$(NTW_SYNTH_BUILDS))

syn-build-%:
	$(MAKE) --no-print-directory $(foreach run,$(NTW_RUNS_$*),$(call ntw_run_target,$*,$(run))) \
	  $(if $(filter $*,$(NTW_BLOCK_BUILDS)),syn-block-$*)
	@echo "synth $*: every unit$(if $(filter $*,$(NTW_BLOCK_BUILDS)), and the whole block,) met 3.125 ns"

syn-unit-%:
	rm -f $(call ntw_reports,$(call ntw_stem_top,$*),$(call ntw_stem_params,$*))/ntw_synth.rpt
	$(call ntw_flow,$(call ntw_stem_top,$*),$(call ntw_stem_params,$*),clean_synth)
	$(call ntw_flow,$(call ntw_stem_top,$*),$(call ntw_stem_params,$*),$(NTW_SYNTH_FLOW_ARGS_$(call ntw_stem_top,$*)) synth)
	$(MAKE) --no-print-directory syn-time-$*

# the timing step alone, on a unit run's existing synthesis result
syn-time-%:
	rm -f $(call ntw_reports,$(call ntw_stem_top,$*),$(call ntw_stem_params,$*))/ntw_synth.rpt
	$(call ntw_flow,$(call ntw_stem_top,$*),$(call ntw_stem_params,$*),$(call ntw_timing_args,$(call ntw_model_cell,$*)))
	$(if $(filter 0,$(NTW_WRITE_MODEL)),,$(call ntw_models,$(call ntw_results,$(call ntw_stem_top,$*),$(call ntw_stem_params,$*))))
	@echo "synth $*:"
	@$(call ntw_check,$(call ntw_stem_top,$*),$(call ntw_stem_params,$*),synth)

# the summary check alone, of a unit run (build@run) or a whole block (build),
# and of a bank part (build@part) or a bank's glue (build)
syn-check-%:
	@$(if $(findstring @,$*),$(call ntw_check,$(call ntw_stem_top,$*),$(call ntw_stem_params,$*),synth),$(call ntw_check,$*,,synth,block))

syn-part-check-%:
	@$(call ntw_check,$(call ntw_stem_run,$*),,synth,$(call ntw_part_variant,$(call ntw_stem_build,$*)),part)

syn-bank-check-%:
	@$(call ntw_check,ntw_bank,,synth,split_$(NTW_CFG_$*),bank)

# whole block from the unit timing models
#
# The glue of the build (wiring and the reset synchronizer) is synthesized with
# every unit as a black box. Its unit instances are then typed to the unit
# runs: parameter lists are dropped, and device memory managers after the
# first take the ManagerId 1 run. The glue is timed with each unit as the
# timing model its own run wrote, so no flat netlist of the block is built
# (sixteen large banks would not fit in memory), and the block's cells, flops
# and macros are summed over the unit instances.
ntw_model_cell = $(subst .,_,$(call ntw_stem_run,$(1)))
# NTW_WRITE_MODEL=0 on the command line skips a unit's timing models, which
# only the block run reads
#
# The timing step writes one OpenSTA script per corner, and the models are
# written from them after it has exited, one corner at a time, so that only
# one copy of a large netlist is in memory.
define ntw_models
for corner in $(NTW_MODEL_CORNERS); do \
  script=$(abspath $(1))/ntw_model_$$corner.tcl; \
  test -f $$script || { echo "missing: $$script"; exit 1; }; \
  ( cd $(FLOW_HOME) && $(NTW_MEM_CAP) sta -no_splash -exit $$script \
    > $(abspath $(1))/ntw_model_$$corner.log 2>&1 ); \
  test -f $(abspath $(1))/ntw_model_$$corner.lib \
    || { echo "no timing model for $$corner, see $(abspath $(1))/ntw_model_$$corner.log"; exit 1; }; \
done
endef
NTW_MODEL_CORNERS = WC BC
ntw_timing_args = run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=ntw_synth \
  NTW_STAGE=synth NTW_MODEL_CELL=$(1)
ntw_split_run = $(and $(filter ntw_bank,$(call ntw_stem_run,$(1))),$(filter $(call ntw_stem_build,$(1)),$(NTW_BANK_SPLIT_BUILDS)))
ntw_unit_results = $(if $(call ntw_split_run,$(1)),$(call ntw_bank_results,$(call ntw_stem_build,$(1))),$(call ntw_results,$(call ntw_stem_top,$(1)),$(call ntw_stem_params,$(1))))
ntw_unit_summary = $(if $(call ntw_split_run,$(1)),$(call ntw_bank_reports,$(call ntw_stem_build,$(1))),$(call ntw_reports,$(call ntw_stem_top,$(1)),$(call ntw_stem_params,$(1))))/ntw_synth.rpt
ntw_run_target = $(if $(call ntw_split_run,$(1)@$(2)),syn-bank-$(1),syn-unit-$(1)@$(2))
ntw_unit_models = $(foreach run,$(NTW_RUNS_$(1)),$(call ntw_unit_results,$(1)@$(run))/ntw_model_$(2).lib)
ntw_unit_files = $(call ntw_unit_models,$(1),WC) $(call ntw_unit_models,$(1),BC) \
  $(foreach run,$(NTW_RUNS_$(1)),$(call ntw_unit_summary,$(1)@$(run)))

syn-block-%:
	rm -f $(call ntw_reports,$*,,block)/ntw_synth.rpt
	rm -rf $(NTW_SYN_BUILD)/$*/block
	mkdir -p $(NTW_SYN_BUILD)/$*/block
	$(call ntw_flow,$*,,clean_synth,glue)
	$(call ntw_flow,$*,,SYNTH_BLACKBOXES="$(NTW_SYNTH_UNITS)" do-yosys-canonicalize do-yosys,glue)
	awk '/^  ntw_[a-z_]+ #\($$/ { type = $$1; skip = 1; next } \
	  skip && /\.ManagerId\(/ { id = $$0; sub(/.*\.ManagerId\(/, "", id); sub(/\).*/, "", id); \
	    sub(/^[0-9]+.s?[bodh]/, "", id); if (id ~ /[1-9a-fA-F]/) type = type "_ManagerId_1" } \
	  skip && /^  \) / { print "  " type " " $$2 " ("; skip = 0; next } \
	  !skip { print }' $(call ntw_results,$*,,glue)/1_2_yosys.v > $(NTW_SYN_BUILD)/$*/block/glue.v
	$(foreach file,$(call ntw_unit_files,$*),test -f $(file) || { echo "missing: $(file)"; exit 1; };)
	mkdir -p $(call ntw_reports,$*,,block)
	rm -f $(NTW_SYN_BUILD)/$*/objects/asap7/$*/block/vars.*
	$(call ntw_flow,$*,,vars,block)
	printf 'source %s\nsource %s\n' $(abspath $(NTW_SYN_BUILD)/$*/objects/asap7/$*/block/vars.tcl) \
	  $(abspath syn/timing.tcl) > $(NTW_SYN_BUILD)/$*/block/timing_run.tcl
	cd $(FLOW_HOME) && $(NTW_MEM_CAP) NTW_STAGE=block \
	  NTW_GLUE_NETLIST=$(abspath $(NTW_SYN_BUILD)/$*/block/glue.v) \
	  NTW_UNIT_MODELS_WC="$(abspath $(call ntw_unit_models,$*,WC))" \
	  NTW_UNIT_MODELS_BC="$(abspath $(call ntw_unit_models,$*,BC))" \
	  NTW_UNIT_SUMMARIES="$(foreach run,$(NTW_RUNS_$*),$(call ntw_model_cell,$*@$(run))=$(abspath $(call ntw_unit_summary,$*@$(run))))" \
	  sta -no_splash -exit $(abspath $(NTW_SYN_BUILD)/$*/block/timing_run.tcl)
	@echo "synth $* whole block:"
	@$(call ntw_check,$*,,synth,block)

# bank split at its sub-units
#
# The bank of each build in NTW_BANK_SPLIT_BUILDS is synthesized part by part
# in make synth, because the flat run of the large bank needs up to 14 GB. The
# bank is elaborated once with the build's Cfg, and syn/split.tcl cuts the
# elaborated netlist at the bank's instances, so each part is synthesized with
# exactly the parameters the bank gives it. Each part is sized and timed at its
# ports like a unit. The bank's glue is then timed in OpenSTA with every part
# as its sized netlist, which gives the paths across parts exactly.
#
# Parts write no timing models, because write_timing_model takes minutes per
# thousand input bits and the bank's parts have up to 4,214. The bank's own
# model is written only for a build whose whole block is timed. The flat run
# stays as syn-unit-<build>@ntw_bank.
NTW_BANK_SPLIT_BUILDS ?= ntw_large ntw_small
NTW_BANK_PARTS = ntw_bank_issue ntw_bank_lookup ntw_bank_walker ntw_fifo_snoop_defer \
  ntw_mshr_chain ntw_combine ntw_bank_data ntw_atomic_alu ntw_bank_reply \
  ntw_fifo_snoop_rsp ntw_tag_pipe ntw_data_array ntw_mshr ntw_evict_wb
NTW_SYNTH_FLOW_ARGS_ntw_evict_wb = SYNTH_MEMORY_MAX_BITS=8192

ntw_part_variant = bank_$(NTW_CFG_$(1))
ntw_split_dir = $(NTW_SYN_BUILD)/ntw_bank/split/$(1)
ntw_bank_results = $(call ntw_results,ntw_bank,,split_$(NTW_CFG_$(1)))
ntw_bank_reports = $(call ntw_reports,ntw_bank,,split_$(NTW_CFG_$(1)))
ntw_part_results = $(call ntw_results,$(2),,$(call ntw_part_variant,$(1)))
ntw_part_reports = $(call ntw_reports,$(2),,$(call ntw_part_variant,$(1)))
ntw_part_netlists = $(foreach part,$(NTW_BANK_PARTS),$(call ntw_part_results,$(1),$(part))/ntw_sized.v)
ntw_part_budgets = $(foreach part,$(NTW_BANK_PARTS),$(call ntw_part_reports,$(1),$(part))/ntw_synth_budget.rpt)
ntw_part_files = $(call ntw_part_netlists,$(1)) $(call ntw_part_budgets,$(1)) \
  $(foreach part,$(NTW_BANK_PARTS),$(call ntw_part_reports,$(1),$(part))/ntw_synth.rpt)

syn-bank-%:
	rm -f $(call ntw_bank_reports,$*)/ntw_synth.rpt
	$(MAKE) --no-print-directory syn-split-$*
	$(MAKE) --no-print-directory -k $(foreach part,$(NTW_BANK_PARTS),syn-part-$*@$(part)); \
	  parts=$$?; $(MAKE) --no-print-directory syn-bank-glue-$* && exit $$parts

# elaboration and split alone, after which single parts can be run again
syn-split-%:
	$(call ntw_flow,ntw_bank,Cfg $(NTW_CFG_$*),clean_synth do-yosys-canonicalize,elab_$(NTW_CFG_$*))
	rm -rf $(call ntw_split_dir,$*)
	mkdir -p $(call ntw_split_dir,$*)
	$(NTW_MEM_CAP) NTW_SPLIT_TOP=ntw_bank NTW_SPLIT_DIR=$(call ntw_split_dir,$*) \
	  NTW_SPLIT_INPUT=$(call ntw_results,ntw_bank,,elab_$(NTW_CFG_$*))/1_1_yosys_canonicalize.rtlil \
	  NTW_SPLIT_PARTS="$(NTW_BANK_PARTS)" \
	  $(YOSYS) -q -l $(call ntw_split_dir,$*)/split.log -c $(abspath syn/split.tcl)

# one part of a split bank, build@part, from the split netlist
syn-part-%:
	rm -f $(call ntw_part_reports,$(call ntw_stem_build,$*),$(call ntw_stem_run,$*))/ntw_synth.rpt
	$(call ntw_flow,$(call ntw_stem_run,$*),,NTW_PART=1 clean_synth,$(call ntw_part_variant,$(call ntw_stem_build,$*)))
	mkdir -p $(call ntw_part_results,$(call ntw_stem_build,$*),$(call ntw_stem_run,$*))
	cp $(call ntw_split_dir,$(call ntw_stem_build,$*))/$(call ntw_stem_run,$*).rtlil \
	  $(call ntw_part_results,$(call ntw_stem_build,$*),$(call ntw_stem_run,$*))/1_1_yosys_canonicalize.rtlil
	$(call ntw_flow,$(call ntw_stem_run,$*),,NTW_PART=1 $(NTW_SYNTH_FLOW_ARGS_$(call ntw_stem_run,$*)) do-yosys do-1_synth,$(call ntw_part_variant,$(call ntw_stem_build,$*)))
	$(MAKE) --no-print-directory syn-part-time-$*

# the timing step alone, on a part's existing synthesis result
syn-part-time-%:
	rm -f $(call ntw_part_reports,$(call ntw_stem_build,$*),$(call ntw_stem_run,$*))/ntw_synth.rpt
	$(call ntw_flow,$(call ntw_stem_run,$*),,NTW_PART=1 NTW_WRITE_MODEL=0 $(call ntw_timing_args,$(call ntw_stem_run,$*)),$(call ntw_part_variant,$(call ntw_stem_build,$*)))
	@echo "synth $(call ntw_stem_build,$*) bank part $(call ntw_stem_run,$*):"
	@$(call ntw_check,$(call ntw_stem_run,$*),,synth,$(call ntw_part_variant,$(call ntw_stem_build,$*)),part)

# the bank's glue with every part as its sized netlist
#
# The flow's vars target appends to vars.tcl, so a variable given on the
# command line of an earlier run (NTW_WRITE_MODEL=0) would stay set in later
# runs. The file is removed before it is written.
syn-bank-glue-%:
	rm -f $(call ntw_bank_reports,$*)/ntw_synth.rpt
	$(call ntw_flow,ntw_bank,,NTW_PART=1 clean_synth,split_$(NTW_CFG_$*))
	mkdir -p $(call ntw_bank_results,$*) $(call ntw_bank_reports,$*)
	cp $(call ntw_split_dir,$*)/glue.rtlil $(call ntw_bank_results,$*)/1_1_yosys_canonicalize.rtlil
	$(call ntw_flow,ntw_bank,,NTW_PART=1 do-yosys,split_$(NTW_CFG_$*))
	$(foreach file,$(call ntw_part_files,$*),test -f $(file) || { echo "missing: $(file)"; exit 1; };)
	rm -f $(NTW_SYN_BUILD)/ntw_bank/objects/asap7/ntw_bank/split_$(NTW_CFG_$*)/vars.*
	$(call ntw_flow,ntw_bank,,NTW_PART=1 vars,split_$(NTW_CFG_$*))
	printf 'source %s\nsource %s\n' $(abspath $(NTW_SYN_BUILD)/ntw_bank/objects/asap7/ntw_bank/split_$(NTW_CFG_$*)/vars.tcl) \
	  $(abspath syn/timing.tcl) > $(call ntw_split_dir,$*)/timing_run.tcl
	cd $(FLOW_HOME) && $(NTW_MEM_CAP) NTW_STAGE=bank \
	  $(if $(filter $*,$(NTW_BLOCK_BUILDS)),NTW_MODEL_CELL=ntw_bank,NTW_WRITE_MODEL=0) \
	  NTW_GLUE_NETLIST=$(abspath $(call ntw_bank_results,$*)/1_2_yosys.v) \
	  NTW_PART_NETLISTS="$(abspath $(call ntw_part_netlists,$*))" \
	  NTW_SPLIT_LISTING=$(abspath $(call ntw_split_dir,$*)/parts.txt) \
	  NTW_PART_BUDGETS="$(foreach part,$(NTW_BANK_PARTS),$(part)=$(abspath $(call ntw_part_reports,$*,$(part))/ntw_synth_budget.rpt))" \
	  sta -no_splash -exit $(abspath $(call ntw_split_dir,$*)/timing_run.tcl) \
	  > $(abspath $(call ntw_split_dir,$*)/timing.log) 2>&1 \
	  || { tail -20 $(abspath $(call ntw_split_dir,$*)/timing.log); exit 1; }
	$(if $(and $(filter $*,$(NTW_BLOCK_BUILDS)),$(filter-out 0,$(or $(NTW_WRITE_MODEL),1))),$(call ntw_models,$(call ntw_bank_results,$*)))
	@echo "synth $* bank from its parts:"
	@$(call ntw_check,ntw_bank,,synth,split_$(NTW_CFG_$*),bank)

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

pnr:
	$(MAKE) --no-print-directory $(addprefix pnr-split-,$(NTW_PNR_SPLITS))
	$(MAKE) --no-print-directory $(addprefix pnr-,$(NTW_PNR_RUNS))

# A layout run is named like a unit run (build@unit) and takes the build's
# Cfg, names a part of a split (split@part), or names a bare top.
# NTW_PNR_PARAMS_<run> adds or overrides parameters for a reduced size. Each
# run has a variant named after it, so that it never cleans a synthesis run of
# the same unit.
ntw_pnr_split = $(if $(findstring @,$(1)),$(filter $(call ntw_stem_build,$(1)),$(NTW_PNR_SPLITS)))
ntw_pnr_top = $(if $(call ntw_pnr_split,$(1)),$(call ntw_stem_run,$(1)),$(if $(findstring @,$(1)),$(call ntw_stem_top,$(1)),$(1)))
ntw_pnr_params = $(if $(call ntw_pnr_split,$(1)),,$(strip $(if $(findstring @,$(1)),$(call ntw_stem_params,$(1))) $(NTW_PNR_PARAMS_$(1))))
ntw_pnr_variant = pnr_$(subst .,_,$(subst @,_,$(1)))
# NTW_LAUNCH_LATENCY=1 starts the input delays behind the clock tree (see the
# constraint file), in layout only
ntw_pnr_flow = $(call ntw_flow,$(call ntw_pnr_top,$(1)),$(call ntw_pnr_params,$(1)),NTW_LAUNCH_LATENCY=1 $(if $(call ntw_pnr_split,$(1)),NTW_PART=1) $(2),$(call ntw_pnr_variant,$(1)))
ntw_pnr_reports = $(call ntw_reports,$(call ntw_pnr_top,$(1)),,$(call ntw_pnr_variant,$(1)))
ntw_pnr_results = $(call ntw_results,$(call ntw_pnr_top,$(1)),,$(call ntw_pnr_variant,$(1)))
ntw_pnr_logs = $(NTW_SYN_BUILD)/$(call ntw_pnr_top,$(1))/logs/asap7/$(call ntw_pnr_top,$(1))/$(call ntw_pnr_variant,$(1))
ntw_pnr_split_dir = $(NTW_SYN_BUILD)/$(NTW_PNR_SPLIT_TOP_$(1))/split/pnr

# synthesis of a run: a part starts from its netlist in the split
#
# The flow's inputs of synthesis (the clock period file among them) are made
# before the part's netlist is put in place, so that the layout steps find the
# netlist newer than them and do not elaborate the part again from source.
define ntw_pnr_part_synth
$(call ntw_pnr_flow,$(1),yosys-dependencies)
test -f $(call ntw_pnr_split_dir,$(call ntw_pnr_split,$(1)))/$(call ntw_pnr_top,$(1)).rtlil \
  || { echo "missing: split netlist of $(1), run make pnr-split-$(call ntw_pnr_split,$(1))"; exit 1; }
mkdir -p $(call ntw_pnr_results,$(1))
cp $(call ntw_pnr_split_dir,$(call ntw_pnr_split,$(1)))/$(call ntw_pnr_top,$(1)).rtlil \
  $(call ntw_pnr_results,$(1))/1_1_yosys_canonicalize.rtlil
$(call ntw_pnr_flow,$(1),$(NTW_SYNTH_FLOW_ARGS_$(call ntw_pnr_top,$(1))) do-yosys do-1_synth)
endef
ntw_pnr_synth = $(if $(call ntw_pnr_split,$(1)),$(call ntw_pnr_part_synth,$(1)),$(call ntw_pnr_flow,$(1),synth))

# NTW_PNR_RESUME=1 keeps the steps a run has finished, for a change that
# touches only later steps
pnr-%:
	rm -f $(call ntw_pnr_reports,$*)/ntw_route.rpt
	$(if $(filter 1,$(NTW_PNR_RESUME)),,$(call ntw_pnr_flow,$*,clean_all))
	$(if $(filter 1,$(NTW_PNR_RESUME)),,$(call ntw_pnr_synth,$*))
	$(call ntw_pnr_flow,$*,$(NTW_PNR_FLOW_ARGS_$*) route)
	$(call ntw_pnr_flow,$*,run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=ntw_route NTW_STAGE=route)
	$(MAKE) --no-print-directory pnr-check-$*

# elaboration of a split at the reduced configuration, cut into its parts
pnr-split-%:
	$(call ntw_flow,$(NTW_PNR_SPLIT_TOP_$*),Cfg $(NTW_PNR_CFG_REDUCED),clean_synth do-yosys-canonicalize,pnr_elab)
	rm -rf $(call ntw_pnr_split_dir,$*)
	mkdir -p $(call ntw_pnr_split_dir,$*)
	$(NTW_MEM_CAP) NTW_SPLIT_TOP=$(NTW_PNR_SPLIT_TOP_$*) NTW_SPLIT_DIR=$(call ntw_pnr_split_dir,$*) \
	  NTW_SPLIT_INPUT=$(call ntw_results,$(NTW_PNR_SPLIT_TOP_$*),,pnr_elab)/1_1_yosys_canonicalize.rtlil \
	  NTW_SPLIT_PARTS="$(NTW_PNR_SPLIT_PARTS_$*)" \
	  $(YOSYS) -q -l $(call ntw_pnr_split_dir,$*)/split.log -c $(abspath syn/split.tcl)

# synthesis alone of a layout run, in the run's own variant, for its cell
# count before a layout is started; pnr-<run> with NTW_PNR_RESUME=1 goes on
# from it
pnr-synth-%:
	$(call ntw_pnr_flow,$*,clean_synth)
	$(call ntw_pnr_synth,$*)
	@cells=$$(awk '/^=== / { top = ($$2 == "$(call ntw_pnr_top,$*)") } \
	  top && $$NF == "cells" { print $$1; exit }' $(call ntw_pnr_reports,$*)/synth_stat.txt); \
	  echo "$$cells" | grep -Eq '^[0-9]+$$' \
	  || { echo "missing: cell count in $(call ntw_pnr_reports,$*)/synth_stat.txt"; exit 1; }; \
	  echo "pnr $* synthesis: $$cells cells"

# the layout checks alone, on a finished run
pnr-check-%:
	@echo "pnr $*:"
	@$(call ntw_check,$(call ntw_pnr_top,$*),,route,$(call ntw_pnr_variant,$*))
	@report=$(call ntw_pnr_reports,$*)/5_route_drc.rpt; \
	  test -f $$report || { echo "missing: router DRC report $$report"; exit 1; }; \
	  awk '/^[ \t]*violation type: / { count++; next } \
	    /^[ \t]*srcs: / { sources++; next } \
	    /^[ \t]*bbox = \(.*\) on Layer [^ ]+$$/ { boxes++; next } \
	    NF == 0 { next } \
	    { print "unparsed DRC line: " $$0; bad = 1 } \
	    END { if (sources != count || boxes != count) { \
	            print "unparsed DRC report: " count + 0 " violations, " sources + 0 " sources, " boxes + 0 " boxes"; bad = 1 } \
	          printf "  drc_violations   %d\n", count; \
	          if (count > 0) { print "failed: router DRC violations"; bad = 1 } \
	          exit bad }' $$report
	@log=$(call ntw_pnr_logs,$*)/5_2_route.log; \
	  test -f $$log || { echo "missing: detailed routing log $$log"; exit 1; }; \
	  awk '/^Design area/ { area = $$0 } \
	    END { if (area == "") { print "missing: design area in the detailed routing log"; exit 1 } \
	          if (area !~ /^Design area [0-9.]+ um\^2 [0-9.]+% utilization\.$$/) { print "unparsed: " area; exit 1 } \
	          sub(/^Design area/, "area            ", area); print "  " area }' $$log
	@echo "pnr $*: routed, no DRC violation, timing met at both corners"

# tiled macro wrappers against a reference, with the macro models in dv/syn
NTW_RAM_SOURCES = $(wildcard dv/syn/fake*.sv) rtl/common/ntw_ram_1p.sv \
  rtl/common/ntw_ram_1r1w.sv dv/syn/tb_ram_macros.sv

syn-ram-check:
	mkdir -p $(NTW_SYN_BUILD)/ram
	$(VERILATOR) --binary --timing -Wall -Wno-fatal --top-module tb_ram_macros \
	  -Mdir $(NTW_SYN_BUILD)/ram/macros +define+NTW_ASAP7_MACROS $(NTW_RAM_SOURCES)
	$(NTW_SYN_BUILD)/ram/macros/Vtb_ram_macros
