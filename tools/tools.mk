# Commands of the team's synthesis, router, simulator and equivalence tools. The top Makefile
# calls only the tools-* targets and variables defined here.

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

include $(TOOLS_DIR)/sim.mk

TOOLS_BUILD ?= build

# Macro simulation models are read as trusted text and kept as black boxes
MACRO_MODELS := $(shell sed -e 's/\#.*//' rtl/macros.f)
GATESYN_MACROS := $(foreach model,$(MACRO_MODELS),\
  --ours $(model) --blackbox $(basename $(notdir $(model))))

# Elaboration check of the whole design
ELAB_TOP ?= tl_top
ELAB_LIST ?= rtl/$(ELAB_TOP).f
ELAB_DIR = $(TOOLS_BUILD)/elab

.PHONY: tools-elab tools-versions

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
