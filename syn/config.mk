export PLATFORM = asap7

# The flow sets DESIGN_DIR only after it has read this file
SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# UNIT
# One unit is laid out at a time, named by UNIT, from its own synthesized netlist. A unit with
# settings of its own has them in syn/units/UNIT.mk.
UNIT ?= dky_phase_lock
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
UNIT_BUILD ?= $(abspath $(DESIGN_DIR)/../build/pnr/$(UNIT))

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES ?= $(UNIT_BUILD)/synth/$(UNIT).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(DESIGN_DIR)/unit.sdc

# The reset input is timed from clock tree synthesis on. Once the tree is built the ports take
# its latency, and setup and hold are repaired in full after that.
export PRE_CTS_TCL = $(DESIGN_DIR)/reset_timing.tcl
export POST_CTS_TCL = $(DESIGN_DIR)/post_cts.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# CORNERS
# Setup is closed at the slow corner and hold is checked at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# Defaults for a unit of standard cells alone
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export PLACE_DENSITY ?= 0.60

# Most units have more port bits than a small die has pin slots on every second track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

-include $(SYN_DIR)/units/$(UNIT).mk
