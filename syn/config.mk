export PLATFORM       = asap7
export DESIGN_NAME    = thr_top
export DESIGN_NICKNAME = thr_top

syn_dir := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export SDC_FILE       = $(syn_dir)thr_top.sdc
export VERILOG_FILES  =

# memory macros
macros = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
         fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 \
         fakeram7_64x28 fakeram_256x128 fakeram_256x64 fakeram_32x46 \
         fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeregfile_128x64 \
         fakeregfile_32x46 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach macro,$(macros),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(macros),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
# The halo leaves 12 um in front of every macro pin edge and 24 um between
# two pin edges that face each other. The macros are placed from the
# committed placement, which make pnr-macros writes from the macro placer's
# result after moving each macro across by up to 24 nm, so that the nearest
# M5 track over it lies 4 nm beyond the inner end of its pins. The room
# check after macro placement fails the build where an edge has less than
# 11.5 um, or 23 um.
export MACRO_PLACE_HALO      = 12 12
export MACRO_PIN_ROOM        = 11.5
export MACRO_PIN_TRACK_INSET = 0.004
export MACRO_PLACEMENT_TCL   = $(syn_dir)macro_place.tcl
export POST_MACRO_PLACE_TCL  = $(syn_dir)macro_room.tcl

# no via from M5 onto M4 over a macro, see syn/macro_vias.tcl
export PRE_DETAIL_ROUTE_TCL  = $(syn_dir)macro_vias.tcl

# slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# hold repair after the clock tree and after global route aims 10 ps past
# zero, because the fast corner on extracted wires has differed from the
# global-route estimate by 2 ps, and once held with only 1.2 ps to spare
export HOLD_SLACK_MARGIN = 10

# floorplan
# the margin keeps the macros off the die edge, where the ports are placed
export CORE_UTILIZATION = 40
export CORE_MARGIN      = 12
export PLACE_DENSITY    = 0.55

# slack at each corner and unrouted nets, read by syn/layout_report.py
export POST_FINAL_REPORT_TCL = $(syn_dir)layout_report.tcl
