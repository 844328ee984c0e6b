# The data pins go by the regfile that holds their bits. Bits 64k to
# 64k+63 of the line data of every core's SRSP message (its bits 0 to 511)
# and of every bank's pass data share one half edge, counter-clockwise from
# the lower left corner, slices 0 and 1 on the bottom edge, 2 and 3 on the
# right, 4 and 5 on the top and 6 and 7 on the left. The other pins (valid,
# ready, the other SRSP fields, the control and the clock) are left to the
# pin placer.

proc pin_slice { name } {
  if { [regexp {^srsp\[[0-9]+\]\.srsp\[([0-9]+)\]$} $name -> bit] && $bit < 512 } {
    return [expr { $bit / 64 }]
  }
  if { [regexp {^pass_data\[([0-9]+)\]$} $name -> bit] } {
    return [expr { ($bit % 512) / 64 }]
  }
  return -1
}

set slice_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  if { [$bterm getSigType] in {POWER GROUND} } {
    continue
  }
  # set_io_pin_constraint escapes the brackets of a name itself, and fails
  # on a name that keeps the backslashes of the netlist's escaped names
  set name [string map {\\ {}} [$bterm getName]]
  set slice [pin_slice $name]
  if { $slice >= 0 } {
    dict lappend slice_pins $slice $name
  }
}

# no pin within 5 um of a corner
set corner 5.0
set side [ord::dbu_to_microns [[[ord::get_db_block] getDieArea] dx]]
set half [expr { ($side - 2 * $corner) / 2 }]
set low [format "%.3f-%.3f" $corner [expr { $corner + $half }]]
set high [format "%.3f-%.3f" [expr { $corner + $half }] [expr { $side - $corner }]]

# Regions count upwards on the sides and rightwards on the top, so on the
# top and left edges the counter-clockwise order takes the higher half first.
set regions [list bottom:$low bottom:$high right:$low right:$high \
  top:$high top:$low left:$high left:$low]

for { set slice 0 } { $slice < 8 } { incr slice } {
  set names [dict get $slice_pins $slice]
  puts "pins of slice $slice on [lindex $regions $slice]: [llength $names]"
  set_io_pin_constraint -pin_names $names -region [lindex $regions $slice]
}
