# Every macro of the bank has all its pins on its left edge, on M4, between
# the macro's own M4 supply straps. Left to the macro placer, the directory
# regfiles were packed with their pin edges 2 to 17 um from the next macro
# or facing the wires from the bank's pins. The macros are placed by hand
# instead, in back-to-back pairs with every pin edge facing a channel, the
# data arrays in the corners and the logic in a cross between them, which
# the port to port paths cross in a straight line. The same script blocks M5
# and M4 at the pin edges of the directory regfiles.
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/macros_bd_bank.tcl

# Rows stop 20 um short of either side of a macro. The 12 um channels of the
# data arrays then hold no rows, and no cell, rail or rail via lies within
# 20 um of any pin edge.
export MACRO_ROWS_HALO_X = 20
export MACRO_ROWS_HALO_Y = 2

# fixed die, sized for the pins on each edge
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 660 660
export CORE_AREA ?= 1 1 659 659

# pins spread over the four edges
export IO_CONSTRAINTS = $(PNR_CONFIG_DIR)/pins_bd_bank.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/pins_bd_bank.tcl
export PLACE_PINS_ARGS ?= -min_distance 0.36
