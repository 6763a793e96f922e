# bank ownership and progress at the formal configuration; left out of make formal (see doc/formal.rst)
.PHONY: formal-bank

formal-bank:
	$(call proof_run,bank,bank.sby,own progress)
