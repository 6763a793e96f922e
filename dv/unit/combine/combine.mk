# combining unit: map primitives and ntw_combine testbenches
COMBINE_BUILD := $(BUILD)/combine
COMBINE_MAP_RTL := rtl/ntw_pkg.sv rtl/core/ntw_map_apply.sv rtl/core/ntw_map_compose.sv \
  rtl/core/ntw_map_from_op.sv
COMBINE_TB_PKG := dv/unit/combine/combine_model_pkg.sv dv/unit/combine/combine_encode_pkg.sv
COMBINE_VFLAGS := --binary --timing -Wall --assert --x-initial unique --x-assign unique \
  --build-jobs 2
COMBINE_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1

combine-map-%: $(COMBINE_MAP_RTL) $(COMBINE_TB_PKG) dv/unit/combine/tb_map.sv
	mkdir -p $(COMBINE_BUILD)/map$*
	$(VERILATOR) $(COMBINE_VFLAGS) --top-module tb_map -GWidth=$* --Mdir $(COMBINE_BUILD)/map$* \
	  -o tb rtl/lint.vlt $(COMBINE_MAP_RTL) $(COMBINE_TB_PKG) dv/unit/combine/tb_map.sv
	$(COMBINE_BUILD)/map$*/tb $(COMBINE_RUN_FLAGS)
