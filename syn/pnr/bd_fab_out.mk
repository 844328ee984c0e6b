# The die is set by the 4,573 pins, not by the cells: at 0.13 um of
# edge a pin, two M4 or M5 tracks apart with room to spare, they need a
# side of 150 um.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 150 150
export CORE_AREA ?= 1 1 149 149
