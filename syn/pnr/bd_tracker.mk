# The die is set by the 14,656 pins, not by the cells: at 0.13 um of
# edge a pin, two M4 or M5 tracks apart with room to spare, they need a
# side of 480 um. The cells and the eight regfiles then fill some 18% of
# the core.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 480 480
export CORE_AREA ?= 1 1 479 479

# The macro placer spent over ten minutes on the flat netlist without
# placing the eight regfiles of the snoop data buffer, so they are placed
# by a script.
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/macros_bd_tracker.tcl

# Timing-driven global placement repairs the design at several points on
# its way and was killed for memory after 21 minutes, at 5.9 GB, so it is
# off. Repair after placement, after the clock tree and after global
# routing still times the design.
export GPL_TIMING_DRIVEN = 0
