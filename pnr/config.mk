# Layout settings of every unit

PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= $(UNIT)
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(abspath $(PNR_DIR)/../syn/constraints.sdc)

# Memory macros that the RAM wrappers place
PNR_MACROS = fakeregfile_32x46 fakeregfile_64x64 \
	fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time at the slow and fast corners
# The macros have one Liberty corner only, so both corners read the same macro timing.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Repair hold with a margin, because the routed wires differ from the
# estimate that the repair goes by and the flow repairs no hold after routing
export HOLD_SLACK_MARGIN = 20

# Stop the detailed router after 20 iterations. Units that route clean do so
# well within that, and a unit that does not would otherwise keep it going for
# the default 64.
export DETAILED_ROUTE_END_ITERATION = 20

export NUM_CORES ?= 2

# Hooks
export PRE_FLOORPLAN_TCL = $(PNR_DIR)/floorplan_pins.tcl

# The hook after the clock tree sets the minimum port delays from the tree and
# then repairs timing, so the flow's own repair at that step is skipped.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PNR_DIR)/cts_hold.tcl
