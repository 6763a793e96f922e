ALU_SOURCES := rtl/ntw_pkg.sv rtl/core/ntw_map_add.sv rtl/core/ntw_map_clamp.sv \
  rtl/core/ntw_map_apply.sv rtl/core/ntw_map_constant.sv rtl/core/ntw_fp32_add.sv \
  rtl/core/ntw_atomic_alu.sv rtl/assert/ntw_atomic_alu_sva.sv rtl/assert/ntw_fp32_add_sva.sv \
  dv/unit/alu/tb_alu.sv

# checkers sample the asynchronous reset in disable iff, which SYNCASYNCNET flags
$(BUILD)/alu/Vtb_alu: $(ALU_SOURCES)
	mkdir -p $(BUILD)/alu
	$(VERILATOR) --binary --assert --timing -Wall -Wno-UNUSEDPARAM -Wno-DECLFILENAME \
	  -Wno-SYNCASYNCNET --x-initial unique --x-assign unique --top-module tb_alu \
	  -Mdir $(BUILD)/alu -o Vtb_alu $(ALU_SOURCES) >$(BUILD)/alu.build.log 2>&1 \
	  || (cat $(BUILD)/alu.build.log; exit 1)

alu-test: $(BUILD)/alu/Vtb_alu
	$(BUILD)/alu/Vtb_alu +verilator+rand+reset+2 +verilator+seed+7 \
	  +vectors=dv/tests/cases/fp32_add_vectors.txt

alu-fp32-vectors:
	$(PYTHON) dv/tests/cases/gen_fp32_add_vectors.py

.PHONY: alu-test alu-fp32-vectors
