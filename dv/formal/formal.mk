# proofs at the formal configuration (4-bit words); each task prints its status and depth
FORMAL_BUILD := $(BUILD)/formal
SBY ?= sby

.PHONY: formal-combine
formal: formal-combine

# bmc_inputs2 is bounded at the depth in combine.sby; prove_inputs2 is unbounded (abc pdr).
# sby reads the file list relative to the directory it runs in.
# The same properties at eight inputs were run as a bmc with yices and with bitwuzla and
# neither decided step 5 (the first cycle a group reaches s5) within ten minutes, so eight
# inputs are left to the unit testbench and its bound checker.
formal-combine:
	mkdir -p $(FORMAL_BUILD)/combine
	@status=0; \
	for task in bmc_inputs2 prove_inputs2; do \
	  (cd dv/formal/combine && $(SBY) -f -d $(abspath $(FORMAL_BUILD))/combine/$$task \
	    combine.sby $$task) > $(FORMAL_BUILD)/combine/$$task.log 2>&1; \
	  result=$$(head -n 1 $(FORMAL_BUILD)/combine/$$task/status 2>/dev/null | cut -d' ' -f1); \
	  depth=$$(sed -n "s/^$$task: depth //p" dv/formal/combine/combine.sby); \
	  if [ -z "$$depth" ]; then depth=unbounded; fi; \
	  echo "formal combine $$task: $${result:-NO STATUS} (depth $$depth)"; \
	  if [ "$$result" != "PASS" ]; then status=1; fi; \
	done; \
	exit $$status
