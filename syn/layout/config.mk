# Layout of one unit

LAYOUT_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(LAYOUT_CONFIG_DIR)../asap7.mk
export PLATFORM_DIR

# Design
UNIT_NAME               = $(patsubst mrs_%,%,$(UNIT))
export DESIGN_NAME      = mrs_$(UNIT_NAME)
export DESIGN_NICKNAME  = $(UNIT_NAME)
export PLATFORM         = asap7

# Netlist from synthesis, and the SDC of the block
UNIT_NETLIST           ?= build/pnr/$(UNIT_NAME)/netlist/unit.v
export SYNTH_NETLIST_FILES = $(abspath $(UNIT_NETLIST))
export SDC_FILE         = $(abspath $(LAYOUT_CONFIG_DIR)../mrs_top.sdc)

# RAM macros
export ADDITIONAL_LEFS  = $(RAM_MACRO_LEFS)
export ADDITIONAL_LIBS  = $(RAM_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Corners: slow for the flow, slow and fast for the sign-off
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold past zero, as extraction after routing takes a few ps off the fast corner
export HOLD_SLACK_MARGIN = 10

# Die size from the cell and macro area. At 40% the router left spacing faults
# at register-file pins next to the macro supply rails, so the core is larger.
# The range FFT places 77 register files in nine columns, and at 30% the router
# could not clear the vias at their pin edges in 38 um channels, so it gets 25%.
CORE_UTILIZATION_range_fft = 25

# The writer has 2,529 port bits and few cells, and at 30% its die edge left
# fewer pin positions than ports, so it gets 25% for the pins.
CORE_UTILIZATION_pcw = 25
export CORE_UTILIZATION  = $(or $(CORE_UTILIZATION_$(UNIT_NAME)),30)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Macros in back-to-back columns, pin edges clear of the M5 straps
export MACRO_PLACEMENT_TCL = $(abspath $(LAYOUT_CONFIG_DIR)macro_place.tcl)

# Port delays from the clock pin of a register, so that they follow the tree
export POST_FLOORPLAN_TCL = $(abspath $(LAYOUT_CONFIG_DIR)port_clock.tcl)
