# The die is set by the 15,870 pins, not by the cells: at 0.13 um of
# edge a pin, two M4 or M5 tracks apart with room to spare, they need a
# side of 520 um.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 520 520
export CORE_AREA ?= 1 1 519 519

# each core's pins together, the request side in the middle of the bottom edge
export IO_CONSTRAINTS = $(PNR_CONFIG_DIR)/pins_bd_core_ingress.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/pins_bd_core_ingress.tcl

# The layout on 10 ps missed hold by up to 4.0 ps after routing.
export HOLD_SLACK_MARGIN ?= 20
