export DESIGN_NAME = dky_top
export PLATFORM = asap7

# NETLIST AND CONSTRAINTS
# The flow starts from the netlist of make synth and does not synthesize again
export SYNTH_NETLIST_FILES ?= $(abspath $(DESIGN_DIR)/../build/synth/dky_top.v)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(DESIGN_DIR)/dky.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO = 2 2

# The fakeram macros have no GDS in the platform
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Setup is closed at the slow corner and hold is checked at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# The 36 macros take close to half of the cell area, so the core is left roomy
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60
