# Olivares-RPL layout, ASAP7 RVT, shipped build with its RAM macros

LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = olv_rpl
export DESIGN_NICKNAME = olv_rpl
export SDC_FILE = $(LAYOUT_DIR)olv_rpl_layout.sdc

# RAM macros: replay buffer and receive buffer
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x256.lib $(LIB_DIR)/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)layout_macro_pins.tcl

# The macros are abstracts with no layout, so the GDS merge leaves them empty.
export GDS_ALLOW_EMPTY = fake.*

# corners; the macros have one Liberty view, used at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The 10,154 pins alone would fit on the 270 um square of Olivares-LPM, at
# one pin every second track of M4 and M5. The 49 macros with their halos
# take about 51,000 um2, which is 72 % of that core, so we widen the die to
# 320 um. The macros then cover about half of the core, and the cells (about
# 9,000 um2 after synthesis) have room beside them.
export DIE_AREA = 0 0 320 320
export CORE_AREA = 2.16 2.16 317.84 317.84
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks -corner_avoidance 1

# The reset is timed from clock tree synthesis on, once it is buffered.
export PRE_CTS_TCL = $(LAYOUT_DIR)layout_cts.tcl

# threads a step, four unless NUM_CORES is set on the make command line
export NUM_CORES ?= 4

# slack per corner, unrouted nets and macros, for the sign-off summary
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)layout_signoff.tcl
