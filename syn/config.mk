export PLATFORM = asap7
export DESIGN_NAME ?= gdv_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# the netlist comes from synthesis, so the flow's own synthesis is skipped
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
$(error SYNTH_NETLIST_FILES must name the synthesized netlist)
endif
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(LAYOUT_DIR)/gdv.sdc

# reset pins are timed once placement has buffered their tree
export PRE_FLOORPLAN_TCL = $(LAYOUT_DIR)/untimed_reset.tcl
export PRE_GLOBAL_PLACE_TCL = $(LAYOUT_DIR)/untimed_reset.tcl
export PRE_CTS_TCL = $(LAYOUT_DIR)/reset_timing.tcl

# corners
export CORNER = WC
export CORNERS = WC BC

# macros of the ram mapping
RAM_MACROS = fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the fake macros have no layout, only their outlines and pins
export GDS_ALLOW_EMPTY = fake.*

# floorplan
# The drain sequencer has no macro and a few thousand cells, so its core is filled more densely. Its 800 or so
# pins still fit its edges on the two layers each way given below.
ifeq ($(DESIGN_NAME),gdv_drain)
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.65
endif
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
# macro pins are kept off the tracks above, because vias dropped on them come too close to the macros' rails
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/macro_tracks.tcl

# pins on every track of two layers each way, because a unit laid out alone can have more ports than every second
# track of one layer along its edge holds
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# corner slack, unrouted nets and cells of the routed block
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/layout_report.tcl

# hold is repaired 20 ps past zero at clock tree synthesis, because routed wires later take up to about 10 ps from
# the fast corner's flop-to-macro hold checks
export HOLD_SLACK_MARGIN = 20
