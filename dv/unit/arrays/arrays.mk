ARRAYS_TAG_SOURCES := rtl/ntw_pkg.sv rtl/common/ntw_secded_enc.sv rtl/common/ntw_secded_dec.sv \
  rtl/common/ntw_ram_1r1w.sv rtl/core/ntw_tag_pipe.sv rtl/assert/ntw_tag_pipe_sva.sv \
  dv/unit/arrays/tb_tag_pipe.sv
ARRAYS_DATA_SOURCES := rtl/ntw_pkg.sv rtl/common/ntw_secded_enc.sv rtl/common/ntw_secded_dec.sv \
  rtl/common/ntw_ram_1p.sv rtl/core/ntw_data_array.sv rtl/assert/ntw_data_array_sva.sv \
  dv/unit/arrays/tb_data_array.sv

# checkers sample the asynchronous reset in disable iff, which SYNCASYNCNET flags
ARRAYS_FLAGS := --binary -j 2 --assert --timing -Wall -Wno-UNUSEDPARAM -Wno-DECLFILENAME \
  -Wno-SYNCASYNCNET --x-initial unique --x-assign unique

$(BUILD)/arrays/tag_%/Vtb_tag_pipe: $(ARRAYS_TAG_SOURCES)
	mkdir -p $(BUILD)/arrays
	$(VERILATOR) $(ARRAYS_FLAGS) --top-module tb_tag_pipe -GBuild=$* -Mdir $(BUILD)/arrays/tag_$* \
	  -o Vtb_tag_pipe $(ARRAYS_TAG_SOURCES) >$(BUILD)/arrays/tag_$*.build.log 2>&1 \
	  || (cat $(BUILD)/arrays/tag_$*.build.log; exit 1)

$(BUILD)/arrays/data_%/Vtb_data_array: $(ARRAYS_DATA_SOURCES)
	mkdir -p $(BUILD)/arrays
	$(VERILATOR) $(ARRAYS_FLAGS) --top-module tb_data_array -GBuild=$* -Mdir $(BUILD)/arrays/data_$* \
	  -o Vtb_data_array $(ARRAYS_DATA_SOURCES) >$(BUILD)/arrays/data_$*.build.log 2>&1 \
	  || (cat $(BUILD)/arrays/data_$*.build.log; exit 1)

# build 0 is the large configuration, 1 the small, 2 to 4 the formal one at 4, 2 and 1 sets
arrays-tag-test-%: $(BUILD)/arrays/tag_%/Vtb_tag_pipe
	$(BUILD)/arrays/tag_$*/Vtb_tag_pipe +verilator+rand+reset+2 +verilator+seed+11

arrays-data-test-%: $(BUILD)/arrays/data_%/Vtb_data_array
	$(BUILD)/arrays/data_$*/Vtb_data_array +verilator+rand+reset+2 +verilator+seed+13
