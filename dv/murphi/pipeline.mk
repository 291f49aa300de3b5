# Grant pipeline model of the tracker. The shipped settings must pass, and each
# forwarding switch cleared must fail, so we know the checks can see the bug.

BUILD ?= build
RUMUR ?= rumur
MURPHI_CC ?= gcc
PIPELINE_DIR := $(BUILD)/tracker/murphi
PIPELINE_MODEL := dv/murphi/pipeline.m
PIPELINE_SWITCHES := FORWARD_GRANT FORWARD_RETIRE FORWARD_DEBIT

.PHONY: murphi-pipeline

murphi-pipeline: $(PIPELINE_MODEL)
	@command -v $(RUMUR) >/dev/null || { echo "murphi-pipeline: $(RUMUR) not found on PATH"; exit 1; }
	@mkdir -p $(PIPELINE_DIR)
	@cp $(PIPELINE_MODEL) $(PIPELINE_DIR)/pipeline.m
	@for switch in $(PIPELINE_SWITCHES); do \
	  sed "s/^  $$switch : true;/  $$switch : false;/" $(PIPELINE_MODEL) > $(PIPELINE_DIR)/no_$$switch.m; \
	  grep -q "^  $$switch : false;" $(PIPELINE_DIR)/no_$$switch.m || \
	    { echo "murphi-pipeline: switch $$switch not found"; exit 1; }; \
	done
	@cd $(PIPELINE_DIR) && for model in pipeline $(addprefix no_,$(PIPELINE_SWITCHES)); do \
	  $(RUMUR) $$model.m --output $$model.c && \
	  $(MURPHI_CC) -O2 -mcx16 -o $$model $$model.c -lpthread || exit 1; \
	done
	@cd $(PIPELINE_DIR) && timeout 300 ./pipeline > pipeline.log 2>&1; status=$$?; \
	  grep -h 'states,' pipeline.log; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' pipeline.log; then \
	    echo "murphi-pipeline: shipped model FAILED (see $(PIPELINE_DIR)/pipeline.log)"; exit 1; fi
	@cd $(PIPELINE_DIR) && for switch in $(PIPELINE_SWITCHES); do \
	  timeout 300 ./no_$$switch > no_$$switch.log 2>&1; status=$$?; \
	  if [ $$status -eq 1 ] && grep -q 'error trace' no_$$switch.log; then \
	    echo "murphi-pipeline: without $$switch: $$(grep -A2 'error trace for' no_$$switch.log | tail -1 | sed 's/^[[:space:]]*//')"; \
	  else \
	    echo "murphi-pipeline: without $$switch the model still passes, so its checks are too weak"; exit 1; fi; \
	done
	@echo "murphi-pipeline: passed"
