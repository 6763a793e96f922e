# combining unit: map primitives and ntw_combine testbenches
COMBINE_BUILD := $(BUILD)/combine
COMBINE_MAP_RTL := rtl/ntw_pkg.sv rtl/core/ntw_map_add.sv rtl/core/ntw_map_clamp.sv \
  rtl/core/ntw_map_apply.sv rtl/core/ntw_map_compose.sv rtl/core/ntw_map_from_op.sv
COMBINE_TB_PKG := dv/unit/combine/combine_model_pkg.sv dv/unit/combine/combine_encode_pkg.sv
COMBINE_VFLAGS := --binary --timing -Wall --assert --x-initial unique --x-assign unique \
  --build-jobs 2
COMBINE_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1

# a checker assertion ends a run before the testbench prints its verdict, so make prints it
combine-map-%: $(COMBINE_MAP_RTL) $(COMBINE_TB_PKG) dv/unit/combine/tb_map.sv
	mkdir -p $(COMBINE_BUILD)/map$*
	$(VERILATOR) $(COMBINE_VFLAGS) --top-module tb_map -GWidth=$* --Mdir $(COMBINE_BUILD)/map$* \
	  -o tb rtl/lint.vlt dv/unit/combine/tb.vlt $(COMBINE_MAP_RTL) $(COMBINE_TB_PKG) \
	  dv/unit/combine/tb_map.sv
	$(COMBINE_BUILD)/map$*/tb $(COMBINE_RUN_FLAGS) || { echo "TEST FAILED"; exit 1; }

# combine-unit-<width>-<inputs>-<group percent>; one build serves every group rate
COMBINE_UNIT_RTL := $(COMBINE_MAP_RTL) rtl/core/ntw_map_rebase.sv rtl/core/ntw_map_segments.sv \
  rtl/core/ntw_combine.sv rtl/assert/ntw_combine_sva.sv
COMBINE_UNIT_TB := $(COMBINE_TB_PKG) dv/unit/combine/tb_combine.sv
combine_word = $(word $(2),$(subst -, ,$(1)))

$(COMBINE_BUILD)/unit%/tb: $(COMBINE_UNIT_RTL) $(COMBINE_UNIT_TB) dv/unit/combine/tb.vlt
	mkdir -p $(COMBINE_BUILD)/unit$*
	$(VERILATOR) $(COMBINE_VFLAGS) --top-module tb_combine --Mdir $(COMBINE_BUILD)/unit$* -o tb \
	  -GWidth=$(call combine_word,$*,1) -GInputs=$(call combine_word,$*,2) \
	  rtl/lint.vlt dv/unit/combine/tb.vlt $(COMBINE_UNIT_RTL) $(COMBINE_UNIT_TB)

combine-unit-%:
	$(MAKE) --no-print-directory \
	  $(COMBINE_BUILD)/unit$(call combine_word,$*,1)-$(call combine_word,$*,2)/tb
	$(COMBINE_BUILD)/unit$(call combine_word,$*,1)-$(call combine_word,$*,2)/tb \
	  $(COMBINE_RUN_FLAGS) +group_percent=$(call combine_word,$*,3) || { echo "TEST FAILED"; exit 1; }
