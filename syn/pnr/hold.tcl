# The new clock tree is propagated in the first mode alone, and the flow's
# hold repair has run before the others saw it, so hold is repaired again
# with the tree in every corner's mode.
foreach corner $::env(PNR_CORNERS) {
  set_mode $corner
  set_propagated_clock [all_clocks]
}
set_mode [lindex $::env(PNR_CORNERS) 0]

repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
