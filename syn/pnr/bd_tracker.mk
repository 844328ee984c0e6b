# The die is set by the 14,656 pins, not by the cells. At 0.112 um of edge
# a pin, a little over two M4 or M5 tracks, they need a side of 420 um, and
# the cells and the eight regfiles then fill 26% of the core.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 420 420
export CORE_AREA ?= 1 1 419 419

# The macro placer spent over ten minutes on the flat netlist without
# placing the eight regfiles of the snoop data buffer, so they are placed
# by a script.
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/macros_bd_tracker.tcl

# lookup pins packed in the middle of the bottom edge, the rest by bank and core
export IO_CONSTRAINTS = $(PNR_CONFIG_DIR)/pins_bd_tracker.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/pins_bd_tracker.tcl

# Timing-driven global placement was killed for memory at 5.9 GB when
# several layouts shared the machine. Alone it peaks at 5.5 GB, and the
# layout as a whole at 12.2 GB in detailed routing.
export GPL_TIMING_DRIVEN = 1
