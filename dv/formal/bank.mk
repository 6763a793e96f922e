# bank ownership, its reachability points and bank progress at the formal configuration; each
# task takes longer than make formal allows (see doc/formal.rst), so they run here alone
.PHONY: formal-bank

formal-bank: PROOF_TIMEOUT = 3600
formal-bank:
	$(call proof_run,bank,bank.sby,own reach progress)
