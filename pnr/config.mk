PNR_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME = sid_foc_top
export DESIGN_NICKNAME = sid_foc_top
export PLATFORM = asap7

# the netlist of synthesis and the one constraints file of synthesis and layout
export SYNTH_NETLIST_FILES ?= $(PNR_ROOT)/build/pnr/synth/sid_foc_top.v
export SDC_FILE = $(PNR_ROOT)/syn/sid_foc_top.sdc

# capture buffer macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold is repaired after the clock tree with a margin, because routing took up to 17 ps of hold
# slack from the fast corner of a layout repaired to zero margin.
export HOLD_SLACK_MARGIN = 30

# sign-off figures for the report check
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/signoff.tcl
