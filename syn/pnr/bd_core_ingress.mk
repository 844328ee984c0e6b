# The die is set by the 19,070 pins, not by the cells. Two M4 or M5 tracks
# apart (0.096 um) they take 1,831 um of edge, and a side of 520 um leaves
# 12% of the slots free.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 520 520
export CORE_AREA ?= 1 1 519 519

# each core's pins together, the request side in the middle of the bottom edge
export IO_CONSTRAINTS = $(PNR_CONFIG_DIR)/pins_bd_core_ingress.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/pins_bd_core_ingress.tcl

# with a margin of 10 ps hold was 4.0 ps short after routing
export HOLD_SLACK_MARGIN ?= 20
