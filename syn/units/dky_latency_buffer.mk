# MACROS
# Two 2048x39 memories a lane, 24 in all, which take nearly all of the area
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

# TIMING REPAIR
# Hold is repaired with 50 ps in hand, because detailed routing took up to 46 ps of hold slack
# at the data pins of one lane's memories at BC
export HOLD_SLACK_MARGIN = 50
