# Torsk-L1T blocks on ASAP7, for OpenROAD-flow-scripts

# A unit is laid out on its own by giving its top as DESIGN_NAME
export PLATFORM = asap7
export DESIGN_NAME ?= tsk_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(filter-out $(DESIGN_DIR)/../rtl/lint/%,$(sort $(wildcard $(DESIGN_DIR)/../rtl/*/*.sv)))
export VERILOG_INCLUDE_DIRS = $(DESIGN_DIR)/../rtl/common
export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

# Setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/route_checks.tcl

# Hold is repaired with some room, because the detailed route moves short paths by a few ps
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(DESIGN_DIR)/cts_hold.tcl

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x34.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x34.lib \
                         $(LIB_DIR)/fakeram7_2048x39.lib \
                         $(LIB_DIR)/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40

# tsk_jettime_edge registers the moment rows on their way through, so it has about 20,000 port
# bits on 19,000 cells. At 40 % its die edge holds 7,652 pins on M4 and M5. A die large enough
# for that many pins on two layers gave the clock tree 370 ps of latency, more hold than its
# repair could buy at the inputs, so its pins also take M6 and M7 and the die grows less.
ifeq ($(DESIGN_NAME),tsk_jettime_edge)
export CORE_UTILIZATION = 12
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# At the default density global routing of tsk_mon_hist found 2 % of the die short of tracks,
# up to 140 % of what detailed routing can fill, so its cells are spread further
ifeq ($(DESIGN_NAME),tsk_mon_hist)
export PLACE_DENSITY = 0.50
endif

# Pins on every track, because a sub-module top has thousands of ports on a small die
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
