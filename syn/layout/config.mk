# The make fragment of the layout sets DESIGN_NAME to one unit and
# SYNTH_NETLIST_FILES to its synthesized netlist. Every unit is laid out from
# this file and syn/hnt_top.sdc.
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(LAYOUT_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME ?= hnt_cfg_ctl
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(PROJECT_DIR)/syn/hnt_top.sdc
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/pnr/$(DESIGN_NAME)/synth/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export OPENROAD_EXE = $(PROJECT_DIR)/tools/router

# MACROS
MACROS = fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# The macros have one Liberty view, which serves at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# At 40% and a 2 um halo the router left 725 violations in hnt_tag_cpl, most
# on M4, the layer of its macro pins, so this unit gets a larger core and
# the platform's 10 um halo. With the bank counters of the completion log
# the unit grew, and the router left 291 violations on M4 at 30% and 369 at
# 24%, so its cells are spread at a lower placement density.
ifeq ($(DESIGN_NAME),hnt_tag_cpl)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
export MACRO_PLACE_HALO = 10 10
endif

# PINS
# The units are small behind wide ports (hnt_msg_err has 2,560 pins on 430 um2
# of cells), so pins take every track of two layers in each direction.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# HOOKS
# Reset timing joins the constraints once the reset net has been buffered.
export PRE_CTS_TCL = $(LAYOUT_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl

export NUM_CORES ?= 4
