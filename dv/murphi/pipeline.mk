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
# queue does, and must drain within 4(n + 1) cycles. The tight build shows that a list of three
# stays busy for 10 cycles, and the variant that sets the flag at a load meets 4n. Without the
# wait of a head behind a busy list that still returns, a port that misses one cycle in three
# keeps its list busy. The zero cap build shows that a port whose cap takes no line never
# drains, which is why the cap registers have a floor. It leaves out the drain checks, which
# would otherwise fail first.
DEFERRAL_RUN := bash dv/murphi/run_model.sh dv/murphi/deferral.m $(PIPELINE_BUILD)

.PHONY: murphi-deferral
murphi-pipeline: murphi-deferral

murphi-deferral:
	$(DEFERRAL_RUN) deferral pass
	$(DEFERRAL_RUN) drain_tight "port list drain bound" DRAIN_BOUND=10
	$(DEFERRAL_RUN) drain_at_load pass DRAIN_AT_LOAD=true DRAIN_BOUND=12
	$(DEFERRAL_RUN) no_AGE_FALL "draining port aged to PORT_WAIT" AGE_FALL=0
	$(DEFERRAL_RUN) no_FORWARD_DEFER_BUSY "ID order broken" FORWARD_DEFER_BUSY=false
	$(DEFERRAL_RUN) no_INFLIGHT_CAP "port cap overdrawn" INFLIGHT_CAP=false
	$(DEFERRAL_RUN) no_BUSY_WAIT "port list slow drain bound" BUSY_WAIT=false HDR_CAP=2
	$(DEFERRAL_RUN) no_LOAD_CORRECT "returned head loaded over its port's cap" LOAD_CORRECT=false
	$(DEFERRAL_RUN) zero_cap "all requests granted" PORT_CAP=0 CHECK_DRAINING=false

# Per-peer deferral and return. The design must pass in the three builds, the second with both
# peers and the class limit free at one header, the third with a port that defers reads of its
# own to the peer lists. Each cleared switch must break the check
# named beside it. The two tight builds show that the drain bound is within three cycles of the
# longest drain, and that the append rule needs the deferral's grant cycle as well. A peer that
# stays limited for good returns its lists only by the front watchdog.
# The bucket build is the first plan for the per-ID state, and it pins an ID behind another
# ID's list. The two builds without the bit checks show that a wrong clear also breaks the
# grants.
PEER_RUN := bash dv/murphi/run_model.sh dv/murphi/peer_deferral.m $(PIPELINE_BUILD)

.PHONY: murphi-peer
murphi-pipeline: murphi-peer

murphi-peer:
	$(PEER_RUN) peer pass
	$(PEER_RUN) peer_two_limited pass LIMITED_PEERS=2 CLASS_LIMITS=true HDR_CAP=1
	$(PEER_RUN) peer_other_port pass OTHER_PORT=true HDR_CAP=1
	$(PEER_RUN) peer_drain_tight "deferral lists drain bound" DRAIN_BOUND=9
	$(PEER_RUN) peer_window_2 "list front is not its oldest entry" OTHER_PORT=true HDR_CAP=1 LEAVE_WINDOW=2
	$(PEER_RUN) peer_no_FORWARD_TWO "head granted past its ID's deferred requests" FORWARD_TWO=false
	$(PEER_RUN) peer_no_TAIL_COMPARE "list front is not its oldest entry" TAIL_COMPARE=false
	$(PEER_RUN) peer_no_APPEND_LEAVING "list front is not its oldest entry" APPEND_LEAVING=false
	$(PEER_RUN) peer_no_CLEAR_BLOCK "bit clear with a request deferred" CLEAR_BLOCK=false
	$(PEER_RUN) peer_no_CLEAR_BLOCK_grants "head granted past its ID's deferred requests" CLEAR_BLOCK=false CHECK_BITS=false
	$(PEER_RUN) peer_no_BLOCK_SAME_ROW "bit set with nothing deferred" BLOCK_SAME_ROW=false
	$(PEER_RUN) peer_no_BLOCK_SAME_ROW_grants "head of a free ID deferred" BLOCK_SAME_ROW=false CHECK_BITS=false
	$(PEER_RUN) peer_buckets "ID held behind another ID's list" ID_ROWS=false
	$(PEER_RUN) peer_no_MOVE_BUSY_PORT "ID order broken" MOVE_BUSY_PORT=false
	$(PEER_RUN) peer_limited_for_good pass LIMITS_CLEAR=false HDR_CAP=1
	$(PEER_RUN) peer_no_FRONT_DUE "all requests granted" LIMITS_CLEAR=false FRONT_DUE=false HDR_CAP=1
