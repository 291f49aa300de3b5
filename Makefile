# Tartu-LSL build targets. Every file list rtl/NAME.f builds module NAME; rtl/common.f and
# rtl/macros.f are pieces of the others, and rtl/macros.f (the macro simulation models) is
# added wherever a whole build is read.

SHELL := bash
.DEFAULT_GOAL := help

BUILD := build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= $(shell nproc)

TOOLS_BUILD := $(BUILD)
include tools/tools.mk

.PHONY: help lint test elab model formal coverage mutants flops synth pnr pnr-top clean

help:
	@echo "targets: lint test elab model formal coverage mutants flops synth pnr pnr-top clean"

# Lint of every shipped build with Verilator and slang
LIST_DIR ?= rtl
LINT_LISTS := $(filter-out %/common.f %/macros.f,$(wildcard $(LIST_DIR)/*.f))
LINT_TOPS := $(basename $(notdir $(LINT_LISTS)))
LINT_TARGETS := $(addprefix lint-,$(LINT_TOPS))
VERILATOR_WAIVERS := rtl/lint/verilator_waivers.vlt

.PHONY: $(LINT_TARGETS) lint-tools

lint: $(LINT_TARGETS)
	@[ -n "$(LINT_TOPS)" ] || { echo "lint: no build file lists in $(LIST_DIR)/"; exit 1; }
	@echo "lint: clean in $(words $(LINT_TOPS)) builds ($(LINT_TOPS))"

lint-tools:
	@for tool in $(VERILATOR) $(SLANG); do \
	  command -v $$tool >/dev/null || { echo "lint: $$tool not found on PATH"; exit 1; }; done

$(LINT_TARGETS): lint-%: lint-tools
	@mkdir -p $(BUILD)/lint/$*
	@$(VERILATOR) --lint-only -Wall --Mdir $(BUILD)/lint/$*/verilator $(VERILATOR_WAIVERS) \
	  -f rtl/macros.f -f $(LIST_DIR)/$*.f --top-module $* > $(BUILD)/lint/$*/verilator.log 2>&1 \
	  || { grep -E '^%(Warning|Error)' $(BUILD)/lint/$*/verilator.log; \
	       echo "lint: Verilator FAILED on $* ($(BUILD)/lint/$*/verilator.log)"; exit 1; }
	@$(SLANG) -q -Werror -f rtl/macros.f -f $(LIST_DIR)/$*.f --top $* > $(BUILD)/lint/$*/slang.log 2>&1 \
	  || { grep -E 'error:' $(BUILD)/lint/$*/slang.log; \
	       echo "lint: slang FAILED on $* ($(BUILD)/lint/$*/slang.log)"; exit 1; }
	@echo "lint: $* clean"

# Simulation tests, run by the test runner in dv/
ifneq ($(wildcard dv/dv.mk),)
include dv/dv.mk
test: dv-test
else
test:
	@echo "test: dv/dv.mk is missing, so no tests are defined"
	@echo "0 passed, 1 failed"
	@exit 1
endif

# Elaboration by synthesis: no latch, loop, undriven or multiply driven net
elab: tools-elab

# Protocol models
ifneq ($(wildcard dv/murphi/murphi.mk),)
include dv/murphi/murphi.mk
include dv/murphi/pipeline.mk
model: murphi-model murphi-pipeline
else
model:
	@echo "model: dv/murphi/murphi.mk is missing, so no protocol model is defined"
	@exit 1
endif

# Proofs: every dv/formal/NAME.sby is run in $(BUILD)/formal/NAME. The proofs are independent,
# so make -j runs them side by side; each writes its own result line and the summary reads them.
FORMAL_JOBS := $(wildcard dv/formal/*.sby)
FORMAL_NAMES := $(basename $(notdir $(FORMAL_JOBS)))
FORMAL_RESULTS := $(addprefix $(BUILD)/formal/,$(addsuffix .result,$(FORMAL_NAMES)))

.PHONY: formal-tools $(FORMAL_RESULTS)

formal-tools:
	@[ -n "$(FORMAL_JOBS)" ] || { echo "formal: no proofs in dv/formal"; exit 1; }
	@command -v sby >/dev/null || { echo "formal: sby not found on PATH"; exit 1; }
	@mkdir -p $(BUILD)/formal

$(FORMAL_RESULTS): $(BUILD)/formal/%.result: formal-tools
	@rm -f $@
	@if sby -f -d $(abspath $(BUILD))/formal/$* dv/formal/$*.sby > $(BUILD)/formal/$*.log 2>&1; \
	then echo "formal: PASS $*" > $@; \
	else echo "formal: FAIL $* ($(BUILD)/formal/$*.log)" > $@; fi
	@cat $@

formal: $(FORMAL_RESULTS)
	@failed=0; for name in $(FORMAL_NAMES); do \
	  grep -q '^formal: PASS ' $(BUILD)/formal/$$name.result 2>/dev/null || failed=$$((failed + 1)); \
	done; echo "formal: $$failed of $(words $(FORMAL_NAMES)) proofs failed"; [ $$failed -eq 0 ]

# Line and branch coverage of the RTL over every registered test, built with Verilator
coverage:
	@command -v $(VERILATOR) >/dev/null || { echo "coverage: $(VERILATOR) not found on PATH"; exit 1; }
	@rm -rf $(BUILD)/coverage
	@$(PYTHON) dv/coverage/run.py --out $(abspath $(BUILD))/coverage --jobs $(JOBS)

# Mutants of the units in dv/mutants/units_in_ci.txt, each run against its test on a copy
mutants:
	@$(PYTHON) dv/mutants/run.py --out $(abspath $(BUILD))/mutants --jobs $(JOBS)

# Flip-flops outside the SRAM macros, from a generic synthesis of rtl/tl_top.f with each unit
# kept as its own module, so one run gives the total and every unit's share. FLOPS_ID_WIDTH sets
# tl_top's AxiIdWidth; the target is met at the default of 4 only (doc/known_issues.rst)
FLOPS_TARGET := 60000
FLOPS_ID_WIDTH ?= 4
FLOPS_UNITS := tl_ingress tl_req_queue tl_sched tl_watchdog tl_cc tl_tracker tl_flit_pack \
  tl_flit_unpack tl_retry tl_link_ctrl tl_target tl_csr
FLOPS_MACROS := $(basename $(notdir $(shell sed -e 's/\#.*//' rtl/macros.f)))
FLOPS_READ := read_slang -DSYNTHESIS --keep-hierarchy -G AxiIdWidth=$(FLOPS_ID_WIDTH) \
  $(foreach macro,$(FLOPS_MACROS),--blackboxed-module $(macro)) \
  -f rtl/macros.f -f rtl/tl_top.f --top tl_top; \
  $(foreach unit,$(FLOPS_UNITS),setattr -mod -set keep_hierarchy 1 $(unit)$$*;)

flops:
	@command -v yosys >/dev/null || { echo "flops: yosys not found on PATH"; exit 1; }
	@mkdir -p $(BUILD)/flops
	@TMPDIR=/tmp yosys -q -l $(BUILD)/flops/yosys.log -p '$(FLOPS_READ) script syn/flop_count.ys' \
	  >/dev/null 2>&1 \
	  || { grep -E 'error|ERROR' $(BUILD)/flops/yosys.log | head -20; \
	       echo "flops: synthesis FAILED ($(BUILD)/flops/yosys.log)"; exit 1; }
	@$(PYTHON) syn/flop_report.py --log $(BUILD)/flops/yosys.log --target $(FLOPS_TARGET) \
	  --units "$(FLOPS_UNITS)" --id-width $(FLOPS_ID_WIDTH)

# Full-size synthesis and timing at the slow corner
synth: tools-synth

# Layout of each unit in PNR_UNITS from syn/pnr/config.mk, its figures, the equivalence of every
# routed netlist, and gate-level runs of the full-size netlist of make synth. Every part runs,
# and the target fails if any of them fails. PNR_JOBS units are laid out and checked side by side,
# and the closing lines name each unit or gate-level run that failed, with its first failed step.
PNR_JOBS ?= 3
# Units that the block holds more than once, for the area total
PNR_INSTANCES := tl_ingress=4

pnr:
	@status=0; rm -rf $(PNR_RESULTS); \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) tools-pnr || status=1; \
	$(PYTHON) syn/pnr/pnr_report.py --build $(abspath $(BUILD))/pnr --units "$(PNR_UNITS)" \
	  --instances "$(PNR_INSTANCES)" --results $(PNR_RESULTS) || status=1; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) tools-equivalence || status=1; \
	$(MAKE) --no-print-directory tools-gatesim || status=1; \
	$(PYTHON) syn/pnr/pnr_summary.py --results $(PNR_RESULTS) --units "$(PNR_UNITS)" || status=1; \
	[ $$status -eq 0 ] && echo "pnr: passed" || { echo "pnr: FAILED"; exit 1; }

# Layout of the whole block, flat, from the same configuration, its figures with the worst
# paths between units, and the equivalence of its routed netlist
PNR_TOP_EQ_WALL ?= 7200
PNR_TOP_EQ_THREADS ?= 4

pnr-top:
	@status=0; \
	$(MAKE) --no-print-directory tools-pnr-$(PNR_TOP) || status=1; \
	$(PYTHON) syn/pnr/top_report.py --build $(abspath $(BUILD))/pnr || status=1; \
	$(MAKE) --no-print-directory tools-equivalence-$(PNR_TOP) PNR_EQ_WALL=$(PNR_TOP_EQ_WALL) \
	  PNR_EQ_THREADS=$(PNR_TOP_EQ_THREADS) || status=1; \
	[ $$status -eq 0 ] && echo "pnr-top: passed" || { echo "pnr-top: FAILED"; exit 1; }

clean:
	rm -rf $(BUILD)
