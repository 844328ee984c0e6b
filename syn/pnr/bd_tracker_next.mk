# Settings of the tracker once its line data has moved to bd_snp_data, to
# replace bd_tracker.mk in the same change. The tracker then holds no macro,
# so it has no macro script, and with its 2,300 or so pins the die is set by
# the cells. The flat synthesis before the change has 35,309 um2 of standard
# cells without the regfiles. A core utilization of 40% makes that a core of
# about 297 um. After placement the cells take near 50% of the core if they
# grow by 25% as in the last layout, which had port to port paths to repair,
# and less if they grow less.
export CORE_UTILIZATION = 40

# With no path from port to port, the pins are left to the pin placer.
