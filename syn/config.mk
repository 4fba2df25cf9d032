export PLATFORM    = asap7
export DESIGN_NAME ?= tn_l1d

# Sources of the synthesis build, without the macros' simulation models
export VERILOG_FILES        = $(foreach file,$(filter-out +%,$(shell cat $(DESIGN_DIR)/../rtl/tn_l1d_asap7.f)),\
                                $(if $(findstring /models/,$(file)),,$(DESIGN_DIR)/../$(file)))
export VERILOG_INCLUDE_DIRS = $(DESIGN_DIR)/../rtl/include
export SDC_FILE             = $(DESIGN_DIR)/tn_l1d.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
# The macros' pins sit on M4 along one edge, so the halo is wider across the macro than along
# it. The halo alone does not let tn_data route clean (see macro_blockages.tcl).
export MACRO_PLACE_HALO = 5 2
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# A unit laid out on its own has a couple of thousand port bits on a small die, so pins may take
# every track of the pin layers instead of every second one.
# tn_data is mostly its 80 macros, which with their halos do not fit a core at 40%. Its read
# multiplexers are cells with many pins in a few spots. With the placer's routability aim at its
# default, global routes there used every track, and the detailed router stopped with violations
# over those cells that it does not move, so its aim is lower.
ifeq ($(DESIGN_NAME),tn_data)
export CORE_UTILIZATION      = 25
export GLOBAL_PLACEMENT_ARGS = -routability_target_rc_metric 0.6
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY    = 0.60
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

# ROUTING
# Macros with pins outside their obstruction get routing obstructions over those pins. The
# make include replaces this hook with one that sources the same file and then gives each
# corner a timing mode of its own for the repairs (tools/README.rst).
export PRE_GLOBAL_ROUTE_TCL = $(DESIGN_DIR)/macro_blockages.tcl

# A clean unit converges within a few iterations. Where the router cannot clear the macros'
# pins it would run all 64 iterations for hours, so it stops at 12 and the unit fails on DRC.
export DETAILED_ROUTE_END_ITERATION = 12

# REPORTS
# corners.tcl runs after the final report, from a hook that the make include names
# (tools/README.rst).
