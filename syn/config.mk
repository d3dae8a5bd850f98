# Layout of one block on ASAP7 by OpenROAD-flow-scripts

KD_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
include $(KD_SYN_DIR)/macros.mk

# The caller names the block and gives its netlist as SYNTH_NETLIST_FILES
export PLATFORM = asap7
export DESIGN_NAME ?= kd_ring_sta_pnr
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(KD_SYN_DIR)/kd_rx.sdc

# Memory macros, with the one Liberty view they have at both corners
export ADDITIONAL_LEFS = $(foreach macro,$(KD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Macros on the core edges with their pins toward the core, where they fit
export MACRO_PLACEMENT_TCL = $(KD_SYN_DIR)/macro_place.tcl

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Reset timed from the clock tree on, hold repaired in full after it, and each corner
# reported apart
export PRE_CTS_TCL = $(KD_SYN_DIR)/time_reset.tcl
export POST_CTS_TCL = $(KD_SYN_DIR)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(KD_SYN_DIR)/corner_report.tcl
