# The tracker holds no macro and its 6,489 pins need less edge than the
# cells need core, so the cells set the
# die. At a core utilization of 40% (a core of 292 um) and a placement
# density of 0.6 global routing was left with an overflow of 342,673 tracks
# after 17 of its extra iterations, since every entry's lines run to the
# compares of all four lookups and release engines. The core is therefore
# made about as large as that of the earlier tracker, which routed with
# 26% of it used, and the cells are spread over more of it.
export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.45

# With no path from port to port, the pins are left to the pin placer.

# Timing-driven global placement peaked at 5.5 GB on the larger tracker that
# still held the snoop data buffer.
export GPL_TIMING_DRIVEN = 1
