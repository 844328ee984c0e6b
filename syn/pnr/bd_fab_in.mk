# The die is set by the 4,767 pins, not by the cells: at 0.11 um of edge a
# pin they lie a little over two M4 or M5 tracks apart on a side of 136 um.
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 136 136
export CORE_AREA ?= 1 1 135 135
