MODEL_BUILD ?= $(BUILD)/model
MODEL_TIMEOUT ?= 300
MODELS := ntw_messages ntw_pipeline

model:
	@printf '%-14s %12s %14s %10s  %s\n' model states rules time verdict
	@status=0; \
	for m in $(MODELS); do \
	  sh dv/model/run_model.sh dv/model/$$m.m $(MODEL_BUILD) $(MODEL_TIMEOUT) || status=1; \
	done; \
	exit $$status
