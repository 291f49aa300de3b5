# Commands of the team's synthesis, router, simulator and equivalence tools. The top Makefile
# calls only the tools-* targets and variables defined here.

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

include $(TOOLS_DIR)/sim.mk
include $(TOOLS_DIR)/pnr.mk

TOOLS_BUILD ?= build

# Macro simulation models are read as trusted text and kept as black boxes
MACRO_MODELS := $(shell sed -e 's/\#.*//' rtl/macros.f)
GATESYN_MACROS := $(foreach model,$(MACRO_MODELS),\
  --ours $(model) --blackbox $(basename $(notdir $(model))))

# Elaboration check of the whole design
ELAB_TOP ?= tl_top
ELAB_LIST ?= rtl/$(ELAB_TOP).f
ELAB_DIR = $(TOOLS_BUILD)/elab

.PHONY: tools-elab tools-versions tools-check

# Tools that a CI run needs from this folder's set: the simulator for the tests and synthesis for
# the elaboration check
tools-check:
	@missing=0; for tool in $(POPPY) $(GATESYN); do \
	  command -v $$tool >/dev/null || { echo "tools: $$tool not found on PATH"; missing=1; }; done; \
	  [ $$missing -eq 0 ]

tools-elab:
	@command -v $(GATESYN) >/dev/null || { echo "elab: $(GATESYN) not found on PATH"; exit 1; }
	@test -f $(ELAB_LIST) || { echo "elab: $(ELAB_LIST) is missing"; exit 1; }
	@rm -rf $(ELAB_DIR) && mkdir -p $(ELAB_DIR)
	@echo "elab: $(ELAB_TOP) from $(ELAB_LIST)"
	@$(GATESYN) lint --top $(ELAB_TOP) --rules chip --no-latches --clock clk_i --reset rst_ni \
	  --lists $(ELAB_DIR)/$(ELAB_TOP)_ $(GATESYN_MACROS) -f $(ELAB_LIST) \
	  > $(ELAB_DIR)/$(ELAB_TOP).log 2>&1; status=$$?; \
	findings=$$(grep -E '^(Warning|ERROR|Error)' $(ELAB_DIR)/$(ELAB_TOP).log || true); \
	starts=$$(cat $(ELAB_DIR)/$(ELAB_TOP)_init.txt 2>/dev/null || true); \
	if [ $$status -ne 0 ] || [ -n "$$findings" ] || [ -n "$$starts" ]; then \
	  [ -z "$$findings" ] || echo "$$findings"; \
	  [ -z "$$starts" ] || { echo "start values, which reset must set instead:"; echo "$$starts"; }; \
	  echo "elab: FAILED (exit $$status, full log in $(ELAB_DIR)/$(ELAB_TOP).log)"; exit 1; \
	fi
	@echo "elab: no latch, loop, undriven or multiply driven net in $(ELAB_TOP)"

tools-versions:
	@for tool in $(GATESYN) $(LAYPNR) $(POPPY) $(EQCHECK); do \
	  printf '%s: ' $$tool; $$tool --version 2>&1 | head -n 1; done

# Full-size synthesis at the slow corner of ASAP7
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_VT ?= RVT
SYNTH_CELL_LIBS = $(foreach group,AO OA INVBUF SEQ SIMPLE,\
  $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_$(ASAP7_VT)_SS_nldm_*.lib*))
# Macro libraries come last, because the first library sets the time unit
SYNTH_MACRO_LIBS = $(foreach model,$(MACRO_MODELS),\
  $(ASAP7_LIB_DIR)/$(basename $(notdir $(model))).lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TOP ?= tl_top
SYNTH_LIST ?= rtl/$(SYNTH_TOP).f
SYNTH_SDC ?= syn/tl_top.sdc syn/tl_top_pre_layout.sdc
SYNTH_PARAMS ?=
SYNTH_THREADS ?= 8
SYNTH_DIR = $(TOOLS_BUILD)/synth
SYNTH_SCRIPT := $(TOOLS_DIR)/synth.tcl
SYNTH_LOG = $(SYNTH_DIR)/$(SYNTH_TOP).log

# Sections of the log that the script marks, each written to its own report
SYNTH_REPORTS := cells:$(SYNTH_TOP)_stat.txt estimate:synth_estimate.txt results:synth_results.txt

.PHONY: tools-synth

tools-synth:
	@command -v $(GATESYN) >/dev/null || { echo "synth: $(GATESYN) not found on PATH"; exit 1; }
	@[ -n "$(FLOW_HOME)" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@[ $(words $(SYNTH_CELL_LIBS)) -eq 5 ] || \
	  { echo "synth: ASAP7 $(ASAP7_VT) slow-corner libraries not found in $(ASAP7_LIB_DIR)"; exit 1; }
	@for file in $(SYNTH_MACRO_LIBS) $(SYNTH_SDC) $(SYNTH_LIST); do \
	  [ -f $$file ] || { echo "synth: $$file is missing"; exit 1; }; done
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@echo "synth: $(SYNTH_TOP) from $(SYNTH_LIST) at the slow corner ($(ASAP7_VT))"
	@$(GATESYN) $(SYNTH_SCRIPT) $(SYNTH_TOP) $(SYNTH_LIST) $(SYNTH_DIR) $(SYNTH_THREADS) \
	  $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),lib=$(lib)) \
	  $(foreach pattern,$(SYNTH_DONT_USE),'dont_use=$(pattern)') \
	  $(foreach sdc,$(SYNTH_SDC),sdc=$(sdc)) \
	  $(foreach param,$(SYNTH_PARAMS),param=$(param)) > $(SYNTH_LOG) 2>&1; \
	status=$$?; \
	grep -E '^(Warning|ERROR)|FLOW-04[02]' $(SYNTH_LOG); \
	if [ $$status -ne 0 ] || grep -qE '^(Warning|ERROR)|FLOW-042' $(SYNTH_LOG) \
	   || ! grep -qE 'FLOW-040.* is met' $(SYNTH_LOG); then \
	  echo "synth: FAILED (exit $$status, full log in $(SYNTH_LOG))"; exit 1; fi
	@for report in $(SYNTH_REPORTS); do \
	  section=$${report%%:*}; file=$(SYNTH_DIR)/$${report#*:}; \
	  sed -n "/^==== $$section\$$/,/^==== /{/^==== /d;p}" $(SYNTH_LOG) > $$file; \
	  [ -s $$file ] || { echo "synth: no $$section section in $(SYNTH_LOG)"; exit 1; }; \
	  grep -q '^==== end$$' $(SYNTH_LOG) || { echo "synth: $(SYNTH_LOG) ends early"; exit 1; }; \
	done
	@grep -q '^Path from' $(SYNTH_DIR)/synth_estimate.txt || \
	  { echo "synth: no path in $(SYNTH_DIR)/synth_estimate.txt"; exit 1; }
	@find rtl -type f | sort | xargs sha256sum > $(SYNTH_DIR)/rtl.sha256
	@echo "synth: clock met; netlist, cell counts and synth_estimate.txt in $(SYNTH_DIR)"
