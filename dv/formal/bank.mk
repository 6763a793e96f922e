# bank ownership and bank progress at the formal configuration, one task per property so that
# each reaches its depth alone (see doc/formal.rst)
BANK_OWN_TASKS := own_host own_apply own_device
BANK_LONG_TASKS := own_host_focus own_apply_focus
BANK_REACH_TASKS := reach_apply reach_fill reach_chain reach_snoop reach_regrant_focus \
  reach_upgrade_focus
BANK_REACH_DEEP_TASKS := reach_upgrade reach_regrant reach_convert reach_hold progress_late
BANK_PROGRESS_WITNESSES := progress_full
BANK_PROGRESS_TASKS := progress_head progress_intake progress_snoop progress_mshr progress_chain \
  progress_reply

.PHONY: formal-bank formal-bank-own formal-bank-long formal-bank-reach formal-bank-reach-deep \
  formal-bank-progress
formal: formal-bank
formal-bank: formal-bank-own formal-bank-reach formal-bank-progress
formal-bank-own: $(addprefix formal-bank-task-,$(BANK_OWN_TASKS))
# the focused ownership tasks, which would take make formal past its half hour; not part of make
# formal (see doc/formal.rst)
formal-bank-long: $(addprefix formal-bank-long-,$(BANK_LONG_TASKS))
formal-bank-reach: $(addprefix formal-bank-witness-,$(BANK_REACH_TASKS))
# the cases beyond the ownership depth and the late progress witness; not part of make formal
# (see doc/formal.rst)
formal-bank-reach-deep: $(addprefix formal-bank-deep-,$(BANK_REACH_DEEP_TASKS))
formal-bank-progress: $(addprefix formal-bank-witness-,$(BANK_PROGRESS_WITNESSES)) \
  $(addprefix formal-bank-task-,$(BANK_PROGRESS_TASKS))

# one target a task, so that make -j spreads them over the cores; the limit leaves room for a
# loaded machine, where the reach task has taken ten times its time alone
formal-bank-task-%: PROOF_TIMEOUT = 1500
formal-bank-task-%:
	$(call proof_run,bank,bank.sby,$*)

formal-bank-long-%: PROOF_TIMEOUT = 3600
formal-bank-long-%:
	$(call proof_run,bank,bank.sby,$*)

# a witness task states the cases it must reach as an assertion, so that abc bmc3 can be used,
# and passes only when that assertion fails within the depth; it prints the step reached
define witness_run
	mkdir -p $(PROOF_BUILD)/$(1)
	@start=$$(date +%s); \
	run=$(PROOF_BUILD)/$(1)/$(basename $(2))_$(3); \
	(cd dv/formal/$(1) && timeout $(PROOF_TIMEOUT) $(SBY) -f \
	  -d $(abspath $(PROOF_BUILD))/$(1)/$(basename $(2))_$(3) $(2) $(3)) > $$run.log 2>&1; \
	result=$$(head -n 1 $$run/status 2>/dev/null | cut -d' ' -f1); \
	frame=$$(sed -n 's/.*was asserted in frame \([0-9]*\).*/\1/p' $$run/logfile.txt 2>/dev/null | head -n 1); \
	depth=$$(sed -n "s/^$(3): depth //p" dv/formal/$(1)/$(2)); \
	if [ "$$result" = "FAIL" ] && [ -n "$$frame" ]; then outcome="REACHED at step $$frame"; \
	else outcome="NOT REACHED, $${result:-NO STATUS}"; fi; \
	echo "formal $(basename $(2)) $(3): $$outcome (depth $$depth, $$(( $$(date +%s) - start )) s)"; \
	[ "$$result" = "FAIL" ] && [ -n "$$frame" ]
endef

formal-bank-witness-%: PROOF_TIMEOUT = 1500
formal-bank-witness-%:
	$(call witness_run,bank,bank.sby,$*)

formal-bank-deep-%: PROOF_TIMEOUT = 3600
formal-bank-deep-%:
	$(call witness_run,bank,bank.sby,$*)
