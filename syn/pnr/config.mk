# Layout of one unit of the endpoint, chosen by PNR_UNIT, on ASAP7

PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_UNIT ?= tl_watchdog

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SDC_FILE = $(PNR_ROOT)/syn/pnr/unit.sdc

# Slow and fast corner
export CORNER = WC
export CORNERS = WC BC

# SRAM macros of rtl/macros.f, as LEF and single-corner Liberty
PNR_MACROS := $(basename $(notdir $(shell sed -e 's/\#.*//' $(PNR_ROOT)/rtl/macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Timing reads a copy of each macro library per corner, named NAME_CORNER.lib in
# PNR_MACRO_LIB_DIR, because a library whose name was read before is skipped
ifeq ($(strip $(PNR_MACRO_LIB_DIR)),)
$(error PNR_MACRO_LIB_DIR must name the folder of the per-corner macro libraries)
endif
pnr_corner_libs = $(foreach macro,$(PNR_MACROS),$(PNR_MACRO_LIB_DIR)/$(macro)_$(1).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(call pnr_corner_libs,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(call pnr_corner_libs,BC)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Request queue: 63 register files in two bands, logic between them
ifeq ($(PNR_UNIT),tl_req_queue)
# The die is given by its corners below, and the flow refuses a utilization beside them
export CORE_UTILIZATION =
# A fixed die on the 2.16 um grid of the macro script, with 113 um of rows between the bands. The
# per-peer lists brought about a third more cell area, so the die is 14 grid steps taller than a
# square to keep the cell density of the rows near 40%. The bottom band holds nine groups, and the
# die is 13 grid steps wider than the eight groups of the top band need, so that its pin channels
# stay as wide as before.
export DIE_AREA = 0 0 252.72 254.88
# The core edge sits on the same grid, so the outer macros line up with it
export CORE_AREA = 2.16 2.16 250.56 252.72
# Macros in columns of four around a pin channel, by hand rather than by the macro placer
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/tl_req_queue_macros.tcl
# No rows in the channels and gaps between macros, which are left to the pin wiring
export MACRO_ROWS_HALO_X = 6.48
# Cells spread further than the default to leave room for the 512-bit buses
export PLACE_DENSITY = 0.50
endif

# Target: 36 register files in six columns, with the logic in the channels between them
ifeq ($(PNR_UNIT),tl_target)
# By hand, because the macro placer left 3 to 5 um pin channels and vias dropped on the pins
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/tl_target_macros.tcl
endif

# Tracker: 59 register-file macros, each with all its pins on one long edge
ifeq ($(PNR_UNIT),tl_tracker)
# The macros take two thirds of the cell area, so we leave room for the wires out of their pins
export CORE_UTILIZATION = 30
# Column pairs around pin channels and a corridor across the middle, by hand rather than by the
# macro placer
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/tl_tracker_macros.tcl
endif

# Watchdog: about 120 um2 of cells behind 1,328 ports (the heads and the entries behind them)
ifeq ($(PNR_UNIT),tl_watchdog)
# A die sized by the cells has too little edge for the pins, so the die is given by its corners
export CORE_UTILIZATION =
export DIE_AREA = 0 0 40 40
export CORE_AREA = 2 2 38 38
endif

# Whole block, flat: about 390,000 cells and the 212 macros of all units
ifeq ($(PNR_UNIT),tl_top)
export SDC_FILE = $(PNR_ROOT)/syn/pnr/top.sdc
# A fixed die on the 2.16 um grid, about 40 % filled by the cells and macros
export CORE_UTILIZATION =
export DIE_AREA = 0 0 496.8 496.8
export CORE_AREA = 2.16 2.16 494.64 494.64
# Columns of macros unit by unit, by hand as in the tracker
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/tl_top_macros.tcl
export PLACE_DENSITY = 0.55
endif
