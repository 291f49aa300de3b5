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

# Port deferral and return. The design keeps the drain flag through a refill, as the request
# queue does, and must drain within 4(n + 1) cycles. The tight build shows that a list does stay
# busy for 4n + 2 cycles, and the variant that sets the flag at a load meets 4n. The zero cap
# build shows that a port whose cap takes no line never drains, which is why the cap registers
# have a floor. It leaves out the drain checks, which would otherwise fail first.
DEFERRAL_RUN := bash dv/murphi/run_model.sh dv/murphi/deferral.m $(PIPELINE_BUILD)

.PHONY: murphi-deferral
murphi-pipeline: murphi-deferral

murphi-deferral:
	$(DEFERRAL_RUN) deferral pass
	$(DEFERRAL_RUN) drain_tight "port list drain bound" DRAIN_BOUND=14
	$(DEFERRAL_RUN) drain_at_load pass DRAIN_AT_LOAD=true DRAIN_BOUND=12
	$(DEFERRAL_RUN) no_AGE_FALL "draining port aged to PORT_WAIT" AGE_FALL=0
	$(DEFERRAL_RUN) no_FORWARD_DEFER_BUSY "ID order broken" FORWARD_DEFER_BUSY=false
	$(DEFERRAL_RUN) no_INFLIGHT_CAP "port cap overdrawn" INFLIGHT_CAP=false
	$(DEFERRAL_RUN) no_DRAIN_WAIT "port list drain bound" DRAIN_WAIT=false
	$(DEFERRAL_RUN) no_LOAD_CORRECT "returned head loaded over its port's cap" LOAD_CORRECT=false
	$(DEFERRAL_RUN) zero_cap "all requests granted" PORT_CAP=0 CHECK_DRAINING=false
