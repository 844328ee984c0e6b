# The die is set by the 15,870 pins, not by the cells: at 0.13 um of
# edge a pin, two M4 or M5 tracks apart with room to spare, they need a
# side of 520 um.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 520 520
export CORE_AREA ?= 1 1 519 519
