# The port clock has one latency for both corners, the fast tree's where it
# launches inputs and the slow tree's where it captures outputs. Every port
# path then needs hold padding at one corner, which the flow's buffer budget
# of 20% of the cells does not cover, so hold is repaired again with more.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
