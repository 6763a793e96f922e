# bank ownership and bank progress at the formal configuration, one task per property so that
# each reaches its depth alone (see doc/formal.rst)
BANK_OWN_TASKS := own_host own_device own_apply reach
BANK_PROGRESS_TASKS := progress_head progress_intake progress_snoop progress_mshr progress_chain \
  progress_reply

.PHONY: formal-bank formal-bank-own formal-bank-progress formal-bank-reach-host
formal: formal-bank
formal-bank: formal-bank-own formal-bank-progress
formal-bank-own: $(addprefix formal-bank-task-,$(BANK_OWN_TASKS))
formal-bank-progress: $(addprefix formal-bank-task-,$(BANK_PROGRESS_TASKS))

# one target a task, so that make -j spreads them over the cores; the limit leaves room for a
# loaded machine, where the reach task has taken ten times its time alone
formal-bank-task-%: PROOF_TIMEOUT = 1500
formal-bank-task-%:
	$(call proof_run,bank,bank.sby,$*)

# the upgrade and second-grant cases, which the ownership depth does not reach; not part of
# make formal (see doc/formal.rst)
formal-bank-reach-host: PROOF_TIMEOUT = 3600
formal-bank-reach-host:
	$(call proof_run,bank,bank.sby,reach_host)
