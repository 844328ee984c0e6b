PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_DIR := $(abspath $(PNR_CONFIG_DIR)/..)
include $(SYN_DIR)/asap7.mk

# settings of one unit, ahead of the defaults below
-include $(PNR_CONFIG_DIR)/$(PNR_TOP).mk

export PLATFORM = asap7

# the top and its netlist come from the project's Makefile
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(SYN_DIR)/bd_l2.sdc

# macros
export ADDITIONAL_LEFS = $(MACRO_LEFS)
export ADDITIONAL_LIBS = $(MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO ?= 2 2

# corners, each in a mode of its own that corners.tcl sets up at every step
# in place of the flow's CORNERS, which puts both in one mode
export CORNER = WC
export PNR_CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export LAYER_PARASITICS_FILE = $(PNR_CONFIG_DIR)/corners.tcl
# the flow's metrics report power without naming one of the modes
export SKIP_REPORT_METRICS = 1

# hold repair after the clock tree, with a margin for the wires of routing
export POST_CTS_TCL = $(PNR_CONFIG_DIR)/hold.tcl
export HOLD_SLACK_MARGIN ?= 10

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
