# Each core's SRSP bus stays whole on one edge, and so does the pass data of
# each bank, with no edge over 1,713 pins. Only the data of an SRSP bus is
# used, and the rest of the message stays unconnected beside it. The clock
# is left to the pin placer.
set pass_bits 512
set core_edges {left left left top top top bottom bottom}
set bank_edges {right right right bottom}

proc pin_edge { name } {
  global pass_bits core_edges bank_edges
  if { [regexp {^srsp\[([0-9]+)\]} $name -> core] } {
    return [lindex $core_edges $core]
  }
  if { [regexp {^pass_data\[([0-9]+)\]$} $name -> bit] } {
    return [lindex $bank_edges [expr { $bit / $pass_bits }]]
  }
  return bottom
}

set edge_pins {}
# The pin constraint looks names up as ports, which takes them without the
# escapes of the database (srsp[0].valid, not srsp\[0\].valid).
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [string map {\\ {}} [$bterm getName]]
  if { $name eq "clk" || [$bterm getSigType] in {POWER GROUND} } {
    continue
  }
  dict lappend edge_pins [pin_edge $name] $name
}

dict for { edge names } $edge_pins {
  puts "pins on the $edge edge: [llength $names]"
  set_io_pin_constraint -pin_names $names -region $edge:*
}
