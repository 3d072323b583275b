# MACROS
# One 256x32 memory a lane
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# TIMING REPAIR
# Hold is repaired with 30 ps in hand, because the routed wires left two data pins of one lane
# memory up to 90 ps short of hold
export HOLD_SLACK_MARGIN = 30
