# The die is set by the 6,638 pins, not by the cells. At 0.114 um of edge a
# pin, a little over two M4 or M5 tracks, they need a side of 200 um, and
# the cells and the eight regfiles then fill 12.5% of the core.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 200 200
export CORE_AREA ?= 1 1 199 199

# Regfile k holds bits 64k to 64k+63 of every line, so each regfile is
# placed beside the pins of its own bits, two slices of the line to an edge.
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/macros_bd_snp_data.tcl
export IO_CONSTRAINTS = $(PNR_CONFIG_DIR)/pins_bd_snp_data.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/pins_bd_snp_data.tcl
