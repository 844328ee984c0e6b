# The wide pass and line buses each take an edge of their own, and the
# narrow ports join the bottom edge, so that no edge holds more than about
# 1,400 pins. Left to itself the pin placer puts nearly all 5,037 pins on the
# top edge, where they crowd the cells and the directory macros.
set bus_edges {
  fill.pass top
  done.pass top
  fwd.pass left
  wb.pass left
  replay.pass right
  fwd_data.data right
  evt.evt right
}
set other_edge bottom

set edge_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if { $name eq "clk" || [$bterm getSigType] in {POWER GROUND} } {
    continue
  }
  regsub {\[[0-9]+\]$} $name {} bus
  set edge $other_edge
  if { [dict exists $bus_edges $bus] } {
    set edge [dict get $bus_edges $bus]
  }
  dict lappend edge_pins $edge $name
}

dict for { edge names } $edge_pins {
  puts "pins on the $edge edge: [llength $names]"
  set_io_pin_constraint -pin_names $names -region $edge:*
}
