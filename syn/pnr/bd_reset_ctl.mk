# The die is set by the 1,298 pins, not by the cells: at 0.13 um of
# edge a pin, two M4 or M5 tracks apart with room to spare, they need a
# side of 46 um.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 46 46
export CORE_AREA ?= 1 1 45 45
