BANK_BUILD := $(BUILD)/bank
BANK_RTL := rtl/ntw_pkg.sv rtl/common/ntw_fifo.sv rtl/common/ntw_rr_arb.sv \
  rtl/common/ntw_rr_arb_reg.sv rtl/common/ntw_rr_arb_hold.sv \
  rtl/common/ntw_secded_enc.sv rtl/common/ntw_secded_dec.sv rtl/common/ntw_ram_1p.sv \
  rtl/common/ntw_ram_1r1w.sv rtl/core/ntw_tag_pipe.sv rtl/core/ntw_data_array.sv \
  rtl/core/ntw_map_from_op.sv rtl/core/ntw_map_add.sv rtl/core/ntw_map_clamp.sv \
  rtl/core/ntw_map_compose.sv rtl/core/ntw_map_apply.sv \
  rtl/core/ntw_map_rebase.sv rtl/core/ntw_map_constant.sv \
  rtl/core/ntw_map_segments.sv \
  rtl/core/ntw_combine.sv rtl/core/ntw_fp32_add.sv rtl/core/ntw_atomic_alu.sv \
  rtl/core/ntw_evict_wb.sv rtl/core/ntw_mshr_replay.sv rtl/core/ntw_mshr_chain.sv \
  rtl/core/ntw_mshr.sv \
  rtl/core/ntw_bank_reply.sv rtl/core/ntw_bank_walker.sv rtl/core/ntw_bank_pkg.sv \
  rtl/core/ntw_bank_issue.sv rtl/core/ntw_bank_lookup.sv rtl/core/ntw_bank_data.sv \
  rtl/core/ntw_bank.sv
BANK_SVA := rtl/assert/ntw_fifo_sva.sv rtl/assert/ntw_rr_arb_sva.sv \
  rtl/assert/ntw_rr_arb_reg_sva.sv rtl/assert/ntw_rr_arb_hold_sva.sv \
  rtl/assert/ntw_evict_wb_sva.sv rtl/assert/ntw_mshr_sva.sv rtl/assert/ntw_mshr_chain_sva.sv \
  rtl/assert/ntw_bank_sva.sv rtl/assert/ntw_bank_reply_sva.sv rtl/assert/ntw_bank_data_sva.sv \
  rtl/assert/ntw_atomic_alu_sva.sv rtl/assert/ntw_bank_issue_sva.sv \
  rtl/assert/ntw_bank_lookup_sva.sv rtl/assert/ntw_bank_walker_sva.sv \
  rtl/assert/ntw_mshr_replay_sva.sv
# the bank tests run for about a second each, and every bank mutant rebuilds the bench, so the
# model is compiled without optimisation (83 s of processor time in place of 184 s, with the
# tests running about seven times slower)
BANK_VFLAGS := --binary --timing -Wall --assert --x-initial unique --x-assign unique \
  -j 2 --output-split-cfuncs 3000 -MAKEFLAGS OPT_FAST=-O0 rtl/lint.vlt dv/unit/bank/bank.vlt
BANK_SEED ?= 11
BANK_RUN := +verilator+rand+reset+2 +verilator+seed+$(BANK_SEED)

.PHONY: bank-build

$(BANK_BUILD)/Vtb_bank: $(BANK_RTL) $(BANK_SVA) dv/unit/bank/tb_bank.sv dv/unit/bank/bank.vlt
	mkdir -p $(BANK_BUILD)
	$(VERILATOR) $(BANK_VFLAGS) --Mdir $(BANK_BUILD) --top-module tb_bank \
	  $(BANK_RTL) $(BANK_SVA) dv/unit/bank/tb_bank.sv >$(BANK_BUILD)/build.log 2>&1 \
	  || { cat $(BANK_BUILD)/build.log; exit 1; }

bank-build: $(BANK_BUILD)/Vtb_bank

# the same testbench at eight ports, for groups of up to eight segments
BANK_LARGE_BUILD := $(BUILD)/bank_large

$(BANK_LARGE_BUILD)/Vtb_bank: $(BANK_RTL) $(BANK_SVA) dv/unit/bank/tb_bank.sv dv/unit/bank/bank.vlt
	mkdir -p $(BANK_LARGE_BUILD)
	$(VERILATOR) $(BANK_VFLAGS) -DTB_BANK_LARGE --Mdir $(BANK_LARGE_BUILD) --top-module tb_bank \
	  $(BANK_RTL) $(BANK_SVA) dv/unit/bank/tb_bank.sv >$(BANK_LARGE_BUILD)/build.log 2>&1 \
	  || { cat $(BANK_LARGE_BUILD)/build.log; exit 1; }

bank_large-%: $(BANK_LARGE_BUILD)/Vtb_bank
	$< $(BANK_RUN) $(BANK_ARGS_$*) || { echo "TEST FAILED"; exit 1; }

# one rule per test; the knobs are plusargs of the same testbench
bank-%: $(BANK_BUILD)/Vtb_bank
	$< $(BANK_RUN) $(BANK_ARGS_$*) || { echo "TEST FAILED"; exit 1; }

BANK_ARGS_hits := +requests=2000 +sets=4 +tags=4 +write_percent=40
BANK_ARGS_misses := +requests=3000 +sets=2 +tags=12 +write_percent=40
BANK_ARGS_one_set := +requests=3000 +sets=1 +tags=14 +write_percent=50 +burst_percent=60 \
  +require0=miss_bypass +require1=victim_bypass +require2=merged +require3=cancel \
  +require4=read_after_evict +require5=dirty_victim
BANK_ARGS_host_only := +requests=3000 +sets=2 +tags=12 +device_percent=0
BANK_ARGS_device_only := +requests=3000 +sets=2 +tags=12 +device_percent=100
BANK_ARGS_snoops := +requests=3000 +sets=2 +tags=12 +snoop_permille=60
BANK_ARGS_snoops_one_set := +requests=3000 +sets=1 +tags=10 +snoop_permille=100 +burst_percent=60 \
  +require0=snoop_state +require1=snoop_evict +require2=snoop_park +require3=snoop_defer \
  +require4=rearm +require5=upgrade
BANK_ARGS_slow := +requests=1500 +sets=2 +tags=12 +max_delay=300 +ready_percent=40 +snoop_permille=20
BANK_ARGS_atomics := +requests=3000 +sets=4 +tags=4 +atomic_percent=30 +group_percent=20
BANK_ARGS_atomics_misses := +requests=3000 +sets=2 +tags=12 +atomic_percent=25 +group_percent=20
BANK_ARGS_atomics_snoops := +requests=3000 +sets=1 +tags=10 +atomic_percent=25 +group_percent=20 \
  +snoop_permille=60 +burst_percent=60 +require0=segment_hold +require1=snoop_park
BANK_ARGS_groups := +group_cases +requests=1500 +sets=2 +tags=4 +atomic_percent=20 \
  +group_percent=40 +require0=segment_hold
BANK_ARGS_hot_line := +requests=4000 +sets=1 +tags=2 +atomic_percent=40 +write_percent=40 \
  +burst_percent=90 +group_percent=10
BANK_ARGS_hot_word := +hot_groups=2000 +requests=200 +sets=1 +tags=2 +device_percent=100 \
  +ready_percent=100 +max_delay=8
# hot-word rates for the other families, printed only
BANK_ARGS_hot_boolean := $(BANK_ARGS_hot_word) +hot_family=1
BANK_ARGS_hot_sclamp := $(BANK_ARGS_hot_word) +hot_family=2
BANK_ARGS_hot_uclamp := $(BANK_ARGS_hot_word) +hot_family=3
BANK_ARGS_hot_mixed := $(BANK_ARGS_hot_word) +hot_family=4
BANK_ARGS_maintenance := +requests=2000 +sets=2 +tags=12 +atomic_percent=20 +write_percent=40 \
  +maintenance +require0=acquire_fetch +require1=walk_writeback
BANK_ARGS_maintenance_snoops := +requests=2000 +sets=1 +tags=10 +atomic_percent=20 \
  +write_percent=40 +snoop_permille=40 +maintenance +require0=walk_writeback +require1=snoop_park
BANK_ARGS_flush_race := +requests=3000 +sets=1 +tags=6 +atomic_percent=20 +write_percent=60 \
  +burst_percent=60 +flush_race +require0=flush_hold
BANK_ARGS_fadd := +requests=2000 +sets=2 +tags=4 +atomic_percent=40 +fadd_percent=50
BANK_ARGS_fadd_snoops := +requests=2000 +sets=1 +tags=6 +atomic_percent=40 +fadd_percent=50 \
  +snoop_permille=60 +burst_percent=60 +write_percent=30 +device_percent=0
BANK_ARGS_fadd_groups := +requests=0 +fadd_groups=3000 +sets=2 +tags=4 +device_percent=100 \
  +ready_percent=100 +require0=group_behind_fadd +require1=segment_hold
BANK_ARGS_chain_pending := +requests=300 +sets=2 +tags=8 +atomic_percent=30 +group_percent=20 \
  +chain_case=pending +max_delay=120 +require0=chain_fresh +require1=chain_join
BANK_ARGS_chain_over_buffer := +requests=0 +chain_case=over_buffer +max_delay=200 \
  +require0=chain_full +require1=chain_drain_several
BANK_ARGS_chain_fill_race := +requests=0 +chain_case=fill_race +max_delay=12 \
  +require0=chain_ahead_of_fill +require1=chain_join
BANK_ARGS_chain_cas_park := +requests=0 +chain_case=cas_park +max_delay=120 \
  +require0=chain_park
BANK_ARGS_chain_read_write := +requests=0 +chain_case=read_write +max_delay=120 \
  +require0=chain_park +require1=chain_fresh
BANK_ARGS_chain_poison := +requests=0 +chain_case=poison +max_delay=120 \
  +require0=chain_poison_fill
BANK_ARGS_chain_poison_constant := +requests=0 +chain_case=poison_constant +max_delay=120 \
  +require0=chain_poison_fill
BANK_ARGS_chain_snoop := +requests=0 +chain_case=snoop +max_delay=120 \
  +require0=chain_snoop_wait +require1=chain_join
BANK_ARGS_chain_upgrade := +requests=0 +chain_case=upgrade +max_delay=60 \
  +require0=chain_upgrade +require1=chain_join

# single-fault checks; the hot word rate is the requirement's 7.5 completions per cycle on
# eight ports, taken per port for the four ports of this build
BANK_ARGS_hot_word += +hot_min_rate=3.75
BANK_ARGS_fill_faults := +requests=500 +sets=2 +tags=12 +fill_faults
BANK_ARGS_data_ue := +requests=500 +sets=2 +tags=12 +data_ue
BANK_ARGS_invalidate_update := +requests=1500 +sets=2 +tags=12 +write_percent=40 +atomic_percent=20 \
  +invalidate_update
# every ready of the testbench, port responses included, is high one cycle in ten, so fills
# with data find their reads' lanes full and leave late reads while snoops park
BANK_ARGS_held_replay := +requests=0 +bound_case=held_replay +require0=store_replay \
  +require1=snoop_park
BANK_ARGS_drain_priority := +requests=0 +bound_case=drain_priority +require0=store_fill \
  +require1=drain_urgent
BANK_ARGS_two_reads := +requests=0 +bound_case=two_reads +require0=second_read
BANK_ARGS_three_reads := +requests=0 +bound_case=three_reads +require0=third_read
BANK_ARGS_six_reads := +requests=0 +bound_case=six_reads +require0=sixth_read
BANK_ARGS_seven_reads := +requests=0 +bound_case=seven_reads +require0=sixth_read
BANK_ARGS_acquire_stream := +requests=0 +bound_case=acquire_stream +require0=closed_cancel
BANK_ARGS_chain_hold := +requests=0 +bound_case=chain_hold +max_delay=60 \
  +require0=chain_held +require1=acquire_fetch
BANK_ARGS_replay_repark := +requests=0 +bound_case=replay_repark +max_delay=80 \
  +require0=replay_upgrade +require1=closed_cancel +require2=shared_fill_chain
BANK_ARGS_acquire_race := +requests=0 +bound_case=acquire_race +sets=2 +tags=12 +write_percent=30 \
  +atomic_percent=30 +burst_percent=60 +require0=acquire_block +require1=closed_cancel \
  +require2=acquire_mark
BANK_ARGS_held_mshr_room := +requests=0 +bound_case=held_mshr_room +max_delay=60 \
  +ready_percent=100
BANK_ARGS_evict_snoop_taken := +requests=500 +sets=2 +tags=12 +evict_snoop_cases
BANK_ARGS_held_lanes := +requests=3000 +sets=1 +tags=10 +write_percent=10 +burst_percent=60 \
  +ready_percent=10 +snoop_permille=40 +require0=merged +require1=snoop_park

# the ownership checker on its own, driven through the orders of grants and snoops that the
# host's rules allow: the two crossed cases must pass, and every other case must stop on the
# checker at the write hit
BANK_OWNERSHIP_BUILD := $(BUILD)/bank_ownership
BANK_OWNERSHIP_SOURCES := rtl/ntw_pkg.sv rtl/assert/ntw_bank_formal_sva.sv \
  dv/unit/bank/tb_bank_ownership.sv
BANK_OWNERSHIP_PASS := crossed crossed_inv
BANK_OWNERSHIP_STOP := crossed_data after_grant same_cycle reset

.PHONY: bank-ownership

$(BANK_OWNERSHIP_BUILD)/Vtb_bank_ownership: $(BANK_OWNERSHIP_SOURCES) dv/unit/bank/bank.vlt
	mkdir -p $(BANK_OWNERSHIP_BUILD)
	$(VERILATOR) --binary --timing -Wall --assert -j 2 rtl/lint.vlt dv/unit/bank/bank.vlt \
	  --Mdir $(BANK_OWNERSHIP_BUILD) --top-module tb_bank_ownership $(BANK_OWNERSHIP_SOURCES) \
	  > $(BANK_OWNERSHIP_BUILD)/build.log 2>&1 || { cat $(BANK_OWNERSHIP_BUILD)/build.log; exit 1; }

bank-ownership: $(BANK_OWNERSHIP_BUILD)/Vtb_bank_ownership
	@status=0; \
	for name in $(BANK_OWNERSHIP_PASS); do \
	  log=$(BANK_OWNERSHIP_BUILD)/$$name.log; \
	  if $< +case=$$name > $$log 2>&1 && grep -qx "TEST PASSED" $$log; \
	  then echo "ownership $$name: passed"; \
	  else echo "ownership $$name: FAIL, $$(grep -m1 Error $$log) ($$log)"; status=1; fi; \
	done; \
	for name in $(BANK_OWNERSHIP_STOP); do \
	  log=$(BANK_OWNERSHIP_BUILD)/$$name.log; \
	  if ! $< +case=$$name > $$log 2>&1 && grep -q "^write hit at" $$log \
	    && grep -q "Assertion failed in tb_bank_ownership.u_checker" $$log; \
	  then echo "ownership $$name: stopped on the checker"; \
	  else echo "ownership $$name: FAIL, no stop on the checker at the write hit ($$log)"; status=1; fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "TEST PASSED"; fi; \
	exit $$status
BANK_ARGS_mark_read_after_fill := +requests=0 +bound_case=mark_read_after_fill +max_delay=60 \
  +require0=acquire_mark +require1=mark_shared_hit
BANK_ARGS_mark_abort := +requests=0 +bound_case=mark_abort +max_delay=60 +require0=acquire_mark
BANK_ARGS_rearm_flip := +requests=0 +bound_case=rearm_flip +max_delay=60 +require0=rearm
BANK_ARGS_convert_bias_wait := +requests=0 +bound_case=convert_bias_wait +max_delay=60 \
  +require0=rearm
BANK_ARGS_convert_device_bias := +requests=0 +bound_case=convert_device_bias +max_delay=60
BANK_ARGS_mark_flush_hold := +requests=0 +bound_case=mark_flush_hold +max_delay=60 \
  +require0=hold_acquire_wait
BANK_ARGS_mark_shared_order := +requests=0 +bound_case=mark_shared_order +max_delay=60 \
  +require0=acquire_mark +require1=mark_order_kill
