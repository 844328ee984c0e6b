# The die is set by the 6,638 pins, not by the cells. The busiest edge takes
# 1,713 of them, which at 0.112 um a pin, as in the tracker, need 192 um of
# edge besides the corners. The cells and the eight regfiles then fill 11%
# of the core.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 210 210
export CORE_AREA ?= 1 1 209 209

# The regfiles are placed by script, because their pins lie on the M4 tracks
# only where a macro's origin is on the track grid in y.
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/macros_bd_snp_data.tcl

# each core's SRSP bus and each bank's pass data whole on one edge
export IO_CONSTRAINTS = $(PNR_CONFIG_DIR)/pins_bd_snp_data.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/pins_bd_snp_data.tcl
# after routing, hold was 1.1 ps short at BC with a margin of 10 ps and
# 0.6 ps short at WC with 20 ps
export HOLD_SLACK_MARGIN ?= 30
