# Layout configuration

# The netlist and its top come from the caller, so the same settings serve the whole block and
# each unit taken alone.
export PLATFORM = asap7
export DESIGN_NAME ?= ij2_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(LAYOUT_DIR)/ij2_top.sdc

# Corners
# Each corner is timed in a mode of its own, so that the port clock follows that corner's tree.
# The layout's port clock hook builds the modes from IJ2_CORNERS. The flow's CORNERS is left
# unset, because it would put both corners into one mode.
export CORNER = WC
export IJ2_CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros that the netlist instantiates
LAYOUT_MACROS := $(sort $(shell grep -ho 'fakeram7_[0-9]*x[0-9]*' $(SYNTH_NETLIST_FILES)))
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.62

# Units taken alone have thousands of port bits. Pins go on every track, and the unit with few
# cells behind its ports gets a sparse core so that the edge holds every pin.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
ifneq ($(filter $(DESIGN_NAME),ij2_mem),)
export CORE_UTILIZATION = 15
export PLACE_DENSITY = 0.4
endif

# The 2,048-word macro is 167 um tall and must fit the core upright. Rate control has enough
# cells to hold it at a denser core, which keeps its memory write port paths short.
ifneq ($(filter fakeram7_2048x39,$(LAYOUT_MACROS)),)
ifeq ($(DESIGN_NAME),ij2_pcrd)
export CORE_UTILIZATION = 40
else
export CORE_UTILIZATION = 25
endif
endif

# Repair every failing end, and leave a small hold margin at the fast corner
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10

# The tile message reaches tier-2's closing record voter through the hold buffers of its input,
# and a repair that aims at zero setup slack left it 0.7 ps short. Aim 20 ps past it.
ifeq ($(DESIGN_NAME),ij2_t2)
export SETUP_SLACK_MARGIN = 20
endif
