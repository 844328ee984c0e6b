# The die is set by the 4,158 pins, not by the cells: at 0.13 um of
# edge a pin, two M4 or M5 tracks apart with room to spare, they need a
# side of 136 um.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 136 136
export CORE_AREA ?= 1 1 135 135
