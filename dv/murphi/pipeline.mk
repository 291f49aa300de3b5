# Grant pipeline model. The design must pass, and each forwarding switch cleared must break the
# check named beside it, so we know the checks can see the bug. The tag correction runs at two
# tags, because with one line in each buffer the room runs out before a third tag can.

BUILD ?= build
PIPELINE_BUILD ?= $(BUILD)/murphi/pipeline
PIPELINE_RUN := bash dv/murphi/run_model.sh dv/murphi/pipeline.m $(PIPELINE_BUILD)

.PHONY: murphi-pipeline

murphi-pipeline:
	$(PIPELINE_RUN) pipeline pass
	$(PIPELINE_RUN) no_FORWARD_GRANT "streamed read behind an older read of its ID" FORWARD_GRANT=false
	$(PIPELINE_RUN) no_FORWARD_RETIRE "one chain per ID" FORWARD_RETIRE=false
	$(PIPELINE_RUN) no_FORWARD_DEBIT "buffer room overdrawn" FORWARD_DEBIT=false
	$(PIPELINE_RUN) no_SELECT_POPPED "streamed read behind an older read of its ID" SELECT_POPPED=false
	$(PIPELINE_RUN) no_INFLIGHT_TAGS "read tag overdrawn" INFLIGHT_TAGS=false NUM_TAGS=2
	$(PIPELINE_RUN) no_INFLIGHT_STREAM "streaming buffer room overdrawn" INFLIGHT_STREAM=false
	$(PIPELINE_RUN) no_INFLIGHT_SHARED "shared buffer room overdrawn" INFLIGHT_SHARED=false
	$(PIPELINE_RUN) no_INFLIGHT_ID "streamed read behind an older read of its ID" INFLIGHT_ID=false

# Port deferral and return. The zero cap build shows that a port whose cap takes no line never
# drains, which is why the cap registers have a floor. It leaves out the drain bound, which
# would otherwise fail first. The carry build keeps the PORT_WAIT count across every grant of
# the port, with no restart for a short head.
DEFERRAL_RUN := bash dv/murphi/run_model.sh dv/murphi/deferral.m $(PIPELINE_BUILD)

.PHONY: murphi-deferral
murphi-pipeline: murphi-deferral

murphi-deferral:
	$(DEFERRAL_RUN) deferral pass
	$(DEFERRAL_RUN) count_carries pass SHORT_WAIT=0
	$(DEFERRAL_RUN) no_FORWARD_DEFER_BUSY "ID order broken" FORWARD_DEFER_BUSY=false
	$(DEFERRAL_RUN) no_INFLIGHT_CAP "port cap overdrawn" INFLIGHT_CAP=false
	$(DEFERRAL_RUN) no_DRAIN_WAIT "port list drain bound" DRAIN_WAIT=false
	$(DEFERRAL_RUN) no_LOAD_CORRECT "returned head loaded over its port's cap" LOAD_CORRECT=false
	$(DEFERRAL_RUN) no_DRAIN_AT_LOAD "port list drain bound" DRAIN_AT_LOAD=false
	$(DEFERRAL_RUN) zero_cap "all requests granted" PORT_CAP=0 CHECK_DRAIN_BOUND=false
