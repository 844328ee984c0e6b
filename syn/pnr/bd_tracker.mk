# The tracker holds no macro and has about 2,300 pins, so the cells set the
# die. The flat synthesis has about 34,000 um2 of cells, which a core
# utilization of 40% makes a core of about 290 um on a side.
export CORE_UTILIZATION = 40

# With no path from port to port, the pins are left to the pin placer.

# Timing-driven global placement peaked at 5.5 GB on the larger tracker that
# still held the snoop data buffer.
export GPL_TIMING_DRIVEN = 1
