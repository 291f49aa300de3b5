# Link protocol model. Included by the top Makefile, run by make model.

MURPHI_DIR := dv/murphi
MURPHI_BUILD ?= build/murphi
MURPHI_RUN := bash $(MURPHI_DIR)/run_model.sh $(MURPHI_DIR)/tl_link.m $(MURPHI_BUILD)

.PHONY: murphi-model
murphi-model:
	$(MURPHI_RUN) link_down pass
	$(MURPHI_RUN) retry pass CHANNEL_DEPTH=2 LINK_DOWN=false
	$(MURPHI_RUN) both_ways pass ONE_WAY_DATA=false LINK_DOWN=false
	$(MURPHI_RUN) both_ways_down pass ONE_WAY_DATA=false DOWN_LIMIT=1 CHECK_LIVENESS=false
	$(MURPHI_RUN) no_quiet_time "another session" QUIET_MODE=0 GEN_COUNT=4 DOWN_LIMIT=3
	$(MURPHI_RUN) no_receive_timeout "another session" QUIET_MODE=1 GEN_COUNT=4 DOWN_LIMIT=3
	$(MURPHI_RUN) credit_sample_at_activation "credit view never exceeds the queue" CREDIT_SAMPLE_AT_DOWN=false
	$(MURPHI_RUN) no_flush "another session|credit view" FLUSH_AT_DOWN=false
	$(MURPHI_RUN) any_init_is_reset "link taken down by an init of the live session" SEEN_SET_IGNORED=false
