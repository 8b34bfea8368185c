# Olivares-LPM layout, ASAP7 RVT, default build at LANE_W 320

LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = olv_lpm
export DESIGN_NICKNAME = olv_lpm
export SDC_FILE = $(LAYOUT_DIR)olv_lpm_layout.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The die is set by the pins, not the cells. 10,437 pins at one pin every
# second track (0.096 um on M4 and M5) need 1,002 um of edge, and a 270 um
# square gives 1,072 um after the corners. Pins on neighbouring tracks would
# leave the router no room to drop vias at the edge.
export DIE_AREA = 0 0 270 270
export CORE_AREA = 2.16 2.16 267.84 267.84
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks -corner_avoidance 1

# The reset is timed from clock tree synthesis on, once it is buffered.
export PRE_CTS_TCL = $(LAYOUT_DIR)layout_cts.tcl

# threads a step, four unless NUM_CORES is set on the make command line
export NUM_CORES ?= 4

# The hold repair after global routing works on estimated wires. With no
# margin the routed wires left hold at WC 5.5 ps short, so the repair aims
# 20 ps above zero.
export HOLD_SLACK_MARGIN = 20

# slack per corner and unrouted nets, for the sign-off summary
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)layout_signoff.tcl
