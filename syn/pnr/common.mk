PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

# the netlist of synthesis, written beside the layout
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(DESIGN_NAME).v
export SDC_FILE = $(abspath $(PNR_CONFIG_DIR)../msa.sdc)

include $(PNR_CONFIG_DIR)macros.mk

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# hold repair
# The repair stops at zero slack at the corner it works on, and the companion was left 0.8 ps short
# at BC into an SRAM write-data pin, so it aims 15 ps above zero. The check itself stays at zero.
export HOLD_SLACK_MARGIN = 15

# floorplan
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(abspath $(PNR_CONFIG_DIR)place_regfiles.tcl)

# hooks
export PRE_CTS_TCL = $(abspath $(PNR_CONFIG_DIR)time_resets.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_CONFIG_DIR)signoff_report.tcl)

export NUM_CORES ?= 4
