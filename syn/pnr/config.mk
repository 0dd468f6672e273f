# Layout of one unit of the block on ASAP7, chosen by UNIT

UNIT ?= cbt_syndrome
PNR_CONFIG_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SDC_FILE      = $(PNR_CONFIG_DIR)/cbt_unit.sdc
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)

include $(PNR_CONFIG_DIR)/macros.mk

export ADDITIONAL_LEFS = $(foreach m,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Macro pins off the tracks above
# A macro pin on a track of the next layer up is entered by a via whose
# landing metal reaches the supply straps of fakeregfile_128x64, which begin
# one track behind its pin edge. The hook moves each macro by less than half
# a track pitch so that its pin column sits between those tracks.
export POST_MACRO_PLACE_TCL = $(PNR_CONFIG_DIR)/macro_pin_tracks.tcl

# Tracks behind the pin edge
# A pin column halfway between the tracks still has a track of the layer
# above 12 nm behind its inner edge. Where the tracks outside the edge are
# taken, the router drops its via on that track, and in fakeregfile_128x64
# the landing shorts the supply strap. The units that list the macro in
# UNIT_PIN_KEEPOUT (macros.mk) get such tracks closed by obstructions before
# the detailed route. Every other unit routes as before.
export MACRO_PIN_KEEPOUT = $(UNIT_PIN_KEEPOUT)
ifneq ($(strip $(MACRO_PIN_KEEPOUT)),)
export PRE_DETAIL_ROUTE_TCL = $(PNR_CONFIG_DIR)/macro_pin_keepout.tcl
endif

# Corners
# Setup and hold are repaired and reported at both. CORNER picks the slow one
# for the platform's settings of a single corner.
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# Pin placement
# Pins sit two tracks apart on M4 and M5. A unit whose ports would fill more
# than 80% of those places on the die edge gets a larger die, by a lower
# utilization, from the hook (pin_die.tcl). The hook reads the layers under
# its own names because the flow drops IO_PLACER_H and IO_PLACER_V before the
# floorplan.
export IO_PLACER_H = M4
export IO_PLACER_V = M5
export PIN_MIN_TRACKS = 2
export PIN_SLOT_FILL = 80
export PIN_DIE_H_LAYERS = $(IO_PLACER_H)
export PIN_DIE_V_LAYERS = $(IO_PLACER_V)
export PLACE_PINS_ARGS = -min_distance $(PIN_MIN_TRACKS) -min_distance_in_tracks
export PRE_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)/pin_die.tcl

# Hold is repaired to 20 ps at both corners before the route, to leave room
# for the routed wires, which can take a few picoseconds off it
export HOLD_SLACK_MARGIN = 20
export NUM_CORES ?= 4

# Signoff figures after the detailed route
export POST_DETAIL_ROUTE_TCL = $(PNR_CONFIG_DIR)/route_report.tcl
