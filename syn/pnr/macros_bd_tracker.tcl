# snoop data buffer: the eight regfiles in one row, centred across the upper
# part of the die between the snoop ports on the top edge and the lookup on
# the bottom, pins to the west, with room for the pin wires between them
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}

# x on the site grid of the core, which starts at 1 um. The regfile's pins
# lie on the M4 tracks only where its origin is a multiple of 0.048 um in
# y: at 225.91 um the router found no access to 1,482 of them.
set x 141.346
set y 279.984
foreach pair [lsort -index 0 $macros] {
  set inst [lindex $pair 1]
  $inst setOrient R0
  $inst setOrigin [expr { round($x * $dbu) }] [expr { round($y * $dbu) }]
  $inst setPlacementStatus FIRM
  puts "placed [$inst getName] at $x $y"
  set x [expr { $x + 18.414 }]
}
