# Unit layout, equivalence of the routed units and gate-level runs

PNR_UNITS ?= tl_ingress tl_req_queue tl_sched tl_tracker tl_flit_pack tl_flit_unpack tl_retry \
  tl_target tl_csr tl_cc tl_watchdog tl_link_ctrl
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_SDC := syn/pnr/unit.sdc
PNR_PRE_LAYOUT_SDC := syn/pnr/unit_pre_layout.sdc

# The whole block goes through the same steps, flat, with constraints and a report of its own
PNR_TOP := tl_top
PNR_TOP_SDC := syn/pnr/top.sdc
PNR_DESIGNS = $(sort $(PNR_UNITS) $(PNR_TOP))
pnr_sdc = $(if $(filter $(PNR_TOP),$(1)),$(PNR_TOP_SDC),$(PNR_SDC))
pnr_report_script = $(abspath syn/pnr/$(if $(filter $(PNR_TOP),$(1)),top,unit)_report.tcl)
PNR_DIR = $(abspath $(TOOLS_BUILD))/pnr
PNR_CORES ?= 4
PNR_FLOW_TARGET ?= finish

comma := ,

# Each step of a unit leaves its result in PNR_RESULTS/UNIT.STEP for the summary at the end of
# make pnr. The file says failed, with the step's log, from the start of the step and pass once
# the step has passed, so a step that stops half way reads as failed and one never started has
# no file.
PNR_RESULTS = $(PNR_DIR)/results
pnr_step_start = mkdir -p $(PNR_RESULTS) && echo "failed (log $(2))" > $(PNR_RESULTS)/$(1)
pnr_step_pass = echo pass > $(PNR_RESULTS)/$(1)

# The unit constraints time the ports against a virtual clock, which is given the insertion delay
# of the unit's tree before every step that times the design. Each corner has its own delay, so
# the hook makes a timing mode per corner itself, and the flow is given no CORNERS to load.
PNR_ALIGN_TCL := $(abspath $(TOOLS_DIR)/pnr_align_ports.tcl)
PNR_ALIGN_STEPS := FLOORPLAN GLOBAL_PLACE RESIZE REPAIR_TIMING_POST_PLACE DETAIL_PLACE CTS \
  GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT

# The timer keeps one library per name, and a macro has one Liberty file for all corners. Given
# to both corners as it is, the file is read for the first corner only and skipped with a warning
# for the second. Each corner therefore reads its own copy, with the corner added to the library
# name. The copies keep the date of their source, so make sees nothing new. The corners are
# those of CORNERS in the layout configuration.
PNR_CORNERS := WC BC
pnr_macro_libs = $(PNR_DIR)/$(1)/flow/macro_libs
define pnr_copy_macro_libs
mkdir -p $(call pnr_macro_libs,$(1)) && \
for corner in $(PNR_CORNERS); do for lib in $(SYNTH_MACRO_LIBS); do \
  name=$$(basename $$lib .lib); copy=$(call pnr_macro_libs,$(1))/$${name}_$$corner.lib; \
  sed -e "1s/^library($$name)/library($${name}_$$corner)/" $$lib > $$copy && \
  head -n 1 $$copy | grep -q "^library($${name}_$$corner)" && touch -r $$lib $$copy \
  || { echo "pnr: could not rename the library in a copy of $$lib"; exit 1; }; \
done; done
endef

# The flow's files for a unit. The flow runs one step at a time even under make -j, because
# several of its files come out of another target's recipe and have no rule of their own.
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base
pnr_flow = $(MAKE) --no-print-directory -j 1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  PNR_UNIT=$(1) WORK_HOME=$(PNR_DIR)/$(1)/flow FLOW_VARIANT=base NUM_CORES=$(PNR_CORES) \
  PNR_MACRO_LIB_DIR=$(call pnr_macro_libs,$(1)) CORNERS= PNR_CORNERS="$(PNR_CORNERS)" \
  $(foreach step,$(PNR_ALIGN_STEPS),PRE_$(step)_TCL=$(PNR_ALIGN_TCL)) \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(PNR_DIR)/$(1)/synth/$(1).v \
  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc

.PHONY: tools-pnr tools-pnr-check $(addprefix tools-pnr-,$(PNR_DESIGNS)) \
  $(addprefix tools-pnr-synth-,$(PNR_DESIGNS)) $(addprefix tools-pnr-flow-,$(PNR_DESIGNS)) \
  $(addprefix tools-pnr-report-,$(PNR_DESIGNS)) tools-equivalence $(addprefix tools-equivalence-,$(PNR_DESIGNS))

tools-pnr-check:
	@for tool in $(GATESYN) $(LAYPNR) $(EQCHECK); do \
	  command -v $$tool >/dev/null || { echo "pnr: $$tool not found on PATH"; exit 1; }; done
	@[ -n "$(FLOW_HOME)" ] && [ -f $(FLOW_HOME)/Makefile ] \
	  || { echo "pnr: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }

# Synthesis of one unit, as in tools-synth but with the unit constraints. DESIGN_NAME tells the
# constraints which unit they time, as it does in the layout flow.
$(addprefix tools-pnr-synth-,$(PNR_DESIGNS)): tools-pnr-synth-%: tools-pnr-check
	@for file in $(SYNTH_MACRO_LIBS) $(call pnr_sdc,$*) $(PNR_PRE_LAYOUT_SDC) rtl/$*.f; do \
	  [ -f $$file ] || { echo "pnr: $$file is missing"; exit 1; }; done
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth
	@rm -f $(addprefix $(PNR_RESULTS)/$*.,layout report equivalence)
	@$(call pnr_step_start,$*.synthesis,$(PNR_DIR)/$*/synth/$*.log)
	@echo "pnr: synthesis of $*"
	@DESIGN_NAME=$* $(GATESYN) --top $* \
	  $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
	  $(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)') \
	  $(foreach sdc,$(call pnr_sdc,$*) $(PNR_PRE_LAYOUT_SDC),--sdc $(sdc)) \
	  --reset rst_ni --same-polarity --threads $(PNR_CORES) \
	  --stages $(PNR_DIR)/$*/synth/stages --stat $(PNR_DIR)/$*/synth/$*_stat.txt \
	  -o $(PNR_DIR)/$*/synth/$*.v -f rtl/$*.f > $(PNR_DIR)/$*/synth/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -ne 0 ] || grep -qE '^(Warning|ERROR)|FLOW-042' $(PNR_DIR)/$*/synth/$*.log \
	   || ! grep -qE 'FLOW-040.* is (met with|missed by)' $(PNR_DIR)/$*/synth/$*.log; then \
	  grep -E '^(Warning|ERROR)|FLOW-04[02]' $(PNR_DIR)/$*/synth/$*.log; \
	  echo "pnr: synthesis of $* FAILED (exit $$status, $(PNR_DIR)/$*/synth/$*.log)"; exit 1; fi
	@! grep -E 'FLOW-040.* is missed by' $(PNR_DIR)/$*/synth/$*.log \
	  || echo "pnr: synthesis of $* misses the clock by its estimate, laid out all the same"
	@$(call pnr_step_pass,$*.synthesis)

# Layout of one unit. The netlist and constraints are put where the flow's own synthesis would
# leave them, and make is told they are up to date, so that no later call redoes the stages.
$(addprefix tools-pnr-flow-,$(PNR_DESIGNS)): tools-pnr-flow-%: tools-pnr-synth-%
	@$(call pnr_step_start,$*.layout,$(PNR_DIR)/$*/flow.log)
	@mkdir -p $(call pnr_results,$*)
	@cp -p $(PNR_DIR)/$*/synth/$*.v $(call pnr_results,$*)/1_2_yosys.v
	@cp -p $(call pnr_sdc,$*) $(call pnr_results,$*)/1_2_yosys.sdc
	@$(call pnr_copy_macro_libs,$*)
	@echo "pnr: layout of $* (log in $(PNR_DIR)/$*/flow.log)"
	@$(call pnr_flow,$*) $(PNR_FLOW_TARGET) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$*/flow.log; echo "pnr: layout of $* FAILED"; exit 1; }
	@! grep -h 'STA-1140' $(PNR_DIR)/$*/flow/logs/asap7/$*/base/*.log \
	  || { echo "pnr: a corner of $* was timed without one of its libraries"; exit 1; }
	@$(call pnr_step_pass,$*.layout)

# Figures of the routed unit, taken by the router's timer from the final database
$(addprefix tools-pnr-report-,$(PNR_DESIGNS)): tools-pnr-report-%:
	@$(call pnr_step_start,$*.report,$(PNR_DIR)/$*/report.log)
	@$(call pnr_copy_macro_libs,$*)
	@$(call pnr_flow,$*) run RUN_SCRIPT=$(call pnr_report_script,$*) \
	  RUN_LOG_NAME_STEM=unit_report > $(PNR_DIR)/$*/report.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$*/report.log; echo "pnr: report of $* FAILED"; exit 1; }
	@! grep -E '^(\[ERROR|Error)' $(PNR_DIR)/$*/report.log \
	  || { echo "pnr: report of $* FAILED ($(PNR_DIR)/$*/report.log)"; exit 1; }
	@! grep -h 'STA-1140' $(PNR_DIR)/$*/report.log \
	  || { echo "pnr: a corner of $* was timed without one of its libraries"; exit 1; }
	@$(call pnr_step_pass,$*.report)

# Equivalence of the routed netlist and the RTL. eqcheck wants its inputs one folder below the
# folder it runs in, so everything is copied into in/ first. The macros are boxes of the reference
# and cells of their Liberty files in both designs, so they are compared at their pins. The
# synthesis stages name the macros too, and a stage that names a module the job cannot find is
# dropped from the hints, which is why the macros come from their libraries and not from box
# declarations.
PNR_EQ_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
PNR_EQ_WALL ?= 3600
PNR_EQ_THREADS ?= 2

$(addprefix tools-equivalence-,$(PNR_DESIGNS)): tools-equivalence-%:
	@$(call pnr_step_start,$*.equivalence,$(PNR_DIR)/$*/eqcheck/run.log)
	@test -f $(call pnr_results,$*)/6_final.v || { echo "eqcheck: no routed netlist of $*"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/eqcheck && mkdir -p $(PNR_DIR)/$*/eqcheck/in
	@cp $(call pnr_results,$*)/6_final.v $(PNR_DIR)/$*/eqcheck/in/net.v
	@cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eqcheck/in/stages
	@$(GATESYN) ref --top $* $(foreach model,$(MACRO_MODELS),--blackbox $(basename $(notdir $(model)))) \
	  -o $(PNR_DIR)/$*/eqcheck/in/ref.v --findings $(PNR_DIR)/$*/eqcheck/in/findings.txt \
	  $(MACRO_MODELS) -f rtl/$*.f > $(PNR_DIR)/$*/eqcheck/ref.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$*/eqcheck/ref.log; echo "eqcheck: reference of $* FAILED"; exit 1; }
	@# An x of the reference is allowed: under golden_x free the netlist must agree for every value of it
	@if grep -vE '^(wire|memory|module|file|box|x) ' $(PNR_DIR)/$*/eqcheck/in/findings.txt; then \
	  echo "eqcheck: the reference of $* has findings that the job does not cover"; exit 1; fi
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v']"; \
	  echo "  - ['in/net.v']"; \
	  echo "verilog_design1_top: '$*'"; \
	  echo "verilog_design2_top: '$*'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(PNR_EQ_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_EQ_THREADS)"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; } > $(PNR_DIR)/$*/eqcheck/job.yaml
	@cd $(PNR_DIR)/$*/eqcheck && $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; \
	grep -h 'Verdict:' $(PNR_DIR)/$*/eqcheck/run.log | tail -n 1; \
	if grep -q 'ladder left out' $(PNR_DIR)/$*/eqcheck/run.log; then \
	  grep -h 'ladder left out' $(PNR_DIR)/$*/eqcheck/run.log | cut -c 1-200; \
	  echo "eqcheck: $* was checked without some of the synthesis stages as hints"; fi; \
	if [ $$status -ne 0 ]; then \
	  echo "eqcheck: $* FAILED (exit $$status, $(PNR_DIR)/$*/eqcheck/run.log)"; exit 1; fi
	@echo "eqcheck: $* routed netlist equals its RTL"
	@$(call pnr_step_pass,$*.equivalence)

tools-equivalence: $(addprefix tools-equivalence-,$(PNR_UNITS))

$(addprefix tools-pnr-,$(PNR_DESIGNS)): tools-pnr-%: tools-pnr-flow-%
	@$(MAKE) --no-print-directory tools-pnr-report-$*

tools-pnr: $(addprefix tools-pnr-,$(PNR_UNITS))

# Gate-level runs of the full-size netlist of tools-synth: the reset check from unknown state and
# one top-level test. The testbench sets AxiIdWidth, which a netlist has no longer, so a copy of
# its top without the override is compiled; it holds only because the width is the default.
GATESIM_NETLIST = $(SYNTH_DIR)/tl_top.v
GATESIM_LOG = $(dir $(GATESIM_NETLIST))tl_top.log
GATESIM_RTL_SUMS = $(dir $(GATESIM_NETLIST))rtl.sha256
GATESIM_DIR = $(abspath $(TOOLS_BUILD))/gatesim
GATESIM_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GATESIM_TEST ?= basic_rw
GATESIM_SEED ?= 1
GATESIM_FLAGS = -nospecify --timescale 1ns/1ps
GATESIM_TIMEOUT ?= 7200

.PHONY: tools-gatesim tools-gatesim-setup tools-gatesim-reset tools-gatesim-test

# A failed set-up check is also the result of the set-up step
gatesim_setup_fail = { echo "gatesim: $(1)"; echo "failed: $(1)" > $(PNR_RESULTS)/gate_level.setup; exit 1; }

tools-gatesim-setup:
	@$(call pnr_step_start,gate_level.setup,$(GATESIM_DIR))
	@command -v $(POPPY) >/dev/null || $(call gatesim_setup_fail,$(POPPY) not found on PATH)
	@test -f $(GATESIM_NETLIST) || $(call gatesim_setup_fail,no netlist $(GATESIM_NETLIST) (run make synth))
	@grep -qE 'FLOW-040.* is met' $(GATESIM_LOG) && grep -q '^==== end$$' $(GATESIM_LOG) \
	  || $(call gatesim_setup_fail,$(GATESIM_NETLIST) is not from a passed make synth ($(GATESIM_LOG)))
	@test -f $(GATESIM_RTL_SUMS) && [ "$$(find rtl -type f | wc -l)" -eq "$$(wc -l < $(GATESIM_RTL_SUMS))" ] \
	  && sha256sum --check --quiet --strict $(GATESIM_RTL_SUMS) >/dev/null 2>&1 \
	  || $(call gatesim_setup_fail,the RTL is not that of $(GATESIM_NETLIST) (run make synth))
	@[ -n "$(GATESIM_CELLS)" ] || $(call gatesim_setup_fail,no ASAP7 cell models under FLOW_HOME)
	@grep -qE 'TbIdWidth = 4;' dv/tb/tl_tb_pkg.sv && grep -qE 'AxiIdWidth = 4$$' rtl/tl_top.sv \
	  || $(call gatesim_setup_fail,the testbench ID width is not the netlist's)
	@mkdir -p $(GATESIM_DIR)
	@sed -e '/^ *tl_top #($$/,/^ *) u_dut ($$/c\    tl_top u_dut (' dv/tb/tl_tb_top.sv \
	  > $(GATESIM_DIR)/tl_tb_top.sv
	@! grep -q 'AxiIdWidth' $(GATESIM_DIR)/tl_tb_top.sv \
	  || $(call gatesim_setup_fail,the testbench top did not take the netlist)
	@{ echo "+incdir+rtl/common"; echo "rtl/common/tl_crc_pkg.sv"; echo "rtl/tl_pkg.sv"; \
	  for file in $(GATESIM_CELLS) $(MACRO_MODELS) $(GATESIM_NETLIST); do echo $$file; done; \
	  } > $(GATESIM_DIR)/gates.f
	@{ echo "-f $(GATESIM_DIR)/gates.f"; \
	  sed -e '/^-f rtl/d' -e 's|^dv/tb/tl_tb_top.sv|$(GATESIM_DIR)/tl_tb_top.sv|' dv/tb/tl_tb.f; \
	  } > $(GATESIM_DIR)/test.f
	@{ echo "-f $(GATESIM_DIR)/gates.f"; echo "dv/gate/tl_gate_reset_tb.sv"; } > $(GATESIM_DIR)/reset.f
	@$(call pnr_step_pass,gate_level.setup)

# Both runs start from unknown state: no random start values are given
tools-gatesim-reset: tools-gatesim-setup
	@$(call pnr_step_start,gate_level.reset,$(GATESIM_DIR)/reset.log)
	@echo "gatesim: reset from unknown state"
	@timeout $(GATESIM_TIMEOUT) $(POPPY) sim $(GATESIM_FLAGS) -f $(GATESIM_DIR)/reset.f \
	  --top tl_gate_reset_tb --seed $(GATESIM_SEED) > $(GATESIM_DIR)/reset.log 2>&1; status=$$?; \
	grep -E '^ERROR|TEST (PASSED|FAILED)' $(GATESIM_DIR)/reset.log | head -n 20; \
	if [ $$status -ne 0 ] || ! grep -q 'TEST PASSED' $(GATESIM_DIR)/reset.log; then \
	  echo "gatesim: reset check FAILED (exit $$status, $(GATESIM_DIR)/reset.log)"; exit 1; fi
	@$(call pnr_step_pass,gate_level.reset)

tools-gatesim-test: tools-gatesim-setup
	@$(call pnr_step_start,gate_level.test,$(GATESIM_DIR)/test.log)
	@echo "gatesim: test $(GATESIM_TEST), seed $(GATESIM_SEED)"
	@timeout $(GATESIM_TIMEOUT) $(POPPY) sim $(GATESIM_FLAGS) -f $(GATESIM_DIR)/test.f \
	  --top tl_tb_top --seed $(GATESIM_SEED) +TEST=$(GATESIM_TEST) > $(GATESIM_DIR)/test.log 2>&1; \
	status=$$?; \
	grep -E '^ERROR|TEST (PASSED|FAILED)' $(GATESIM_DIR)/test.log | head -n 20; \
	if [ $$status -ne 0 ] || ! grep -q 'TEST PASSED' $(GATESIM_DIR)/test.log; then \
	  echo "gatesim: $(GATESIM_TEST) FAILED (exit $$status, $(GATESIM_DIR)/test.log)"; exit 1; fi
	@$(call pnr_step_pass,gate_level.test)

# The test runs also when the reset check fails
tools-gatesim:
	@rm -f $(addprefix $(PNR_RESULTS)/gate_level.,setup reset test)
	@$(MAKE) --no-print-directory -k tools-gatesim-reset tools-gatesim-test
