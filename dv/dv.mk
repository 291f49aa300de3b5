# Simulation tests

DV_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DV_ROOT := $(abspath $(DV_DIR)/..)

-include $(DV_ROOT)/tools/sim.mk

DV_BUILD ?= $(DV_ROOT)/build/dv
DV_JOBS ?= 8
PYTHON ?= python3

# TESTS=name[,name...] runs a subset, SEED=N overrides every test's seed.
DV_SELECT = $(if $(TESTS),--only $(TESTS)) $(if $(SEED),--seed $(SEED))

.PHONY: dv-test dv-list

dv-test:
	@if [ -z '$(DV_SIM_RUN)' ]; then \
	  echo "dv-test: no simulator command, DV_SIM_RUN must be set in tools/sim.mk"; \
	  echo "0 passed, 1 failed"; exit 1; fi
	@cd $(DV_ROOT) && $(PYTHON) dv/run_tests.py --build $(DV_BUILD) --jobs $(DV_JOBS) \
	  --run '$(DV_SIM_RUN)' --random-init '$(DV_SIM_RANDOM_INIT)' $(DV_SELECT)

dv-list:
	@cd $(DV_ROOT) && $(PYTHON) dv/run_tests.py --run none --list

