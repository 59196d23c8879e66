export PLATFORM = asap7

rsy_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= small

# BLOCK=dd lays out the dedispersion engine from its own netlists
ifeq ($(BLOCK),dd)
  export DESIGN_NAME = rsy_dd_top
  rsy_synth_dir = synth-dd
else ifeq ($(BLOCK),)
  export DESIGN_NAME = rsy_top
  rsy_synth_dir = synth
else
  $(error BLOCK must be dd or empty, not '$(BLOCK)')
endif

ifeq ($(BUILD),large)
  export SYNTH_NETLIST_FILES = $(rsy_root)/build/$(rsy_synth_dir)/$(DESIGN_NAME).v
else ifeq ($(BUILD),small)
  export SYNTH_NETLIST_FILES = $(rsy_root)/build/$(rsy_synth_dir)-small/$(DESIGN_NAME).v
else
  $(error BUILD must be large or small, not '$(BUILD)')
endif
export SDC_FILE = $(rsy_root)/syn/pnr/constraints.sdc

# RAMs placed as macros
export ADDITIONAL_LEFS = \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners, timed together in every step
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.62

# repair
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 10
export TNS_END_PERCENT = 100

# the synchronized reset is timed from the clock tree on
export PRE_CTS_TCL = $(rsy_root)/syn/pnr/reset_timing.tcl

# per-corner figures for the layout report
export POST_FINAL_REPORT_TCL = $(rsy_root)/syn/pnr/signoff.tcl
