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

# Line and branch coverage of the top-level tests in Verilator
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
DV_COV_DIR ?= $(DV_BUILD)/coverage
DV_COV_TESTS ?= basic_rw random bursts local_errors aperture atomics atomic_race memory_errors \
  link_errors seq_wrap burst_corruption link_bringup link_down reset_0 reset_1 rready_low \
  copy_engine width_change write_fraction
DV_COV_FLAGS = --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint \
  -Wno-style --unroll-count 4 -j $(DV_JOBS) --top-module tl_tb_top

.PHONY: dv-coverage

dv-coverage:
	@mkdir -p $(DV_COV_DIR)
	cd $(DV_ROOT) && $(VERILATOR) $(DV_COV_FLAGS) -f dv/tb/tl_tb.f -Mdir $(DV_COV_DIR)/obj \
	  > $(DV_COV_DIR)/build.log 2>&1 || { tail -20 $(DV_COV_DIR)/build.log; exit 1; }
	@cd $(DV_ROOT) && status=0; for test in $(DV_COV_TESTS); do \
	  $(DV_COV_DIR)/obj/Vtl_tb_top +TEST=$$test +SEED=1 +verilator+seed+1 +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(DV_COV_DIR)/$$test.dat > $(DV_COV_DIR)/$$test.log 2>&1 \
	    && grep -q "TEST PASSED" $(DV_COV_DIR)/$$test.log \
	    && echo "PASS     $$test" || { echo "FAIL     $$test"; status=1; }; \
	done; \
	$(VERILATOR_COVERAGE) --write-info $(DV_COV_DIR)/coverage.info $(DV_COV_DIR)/*.dat; \
	$(PYTHON) dv/coverage_summary.py $(DV_COV_DIR)/coverage.info; exit $$status
