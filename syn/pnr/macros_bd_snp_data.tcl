# The eight regfiles go in one row across the middle of the die, pins to the
# west and none flipped about the x axis, which would put their pins half a
# track off the M4 grid. The 10 um between two macros hold the wires to the
# pins, as in the tracker. Each origin lies on the site grid of the core in x
# and on a multiple of 0.048 um in y, which puts every signal pin on an M4
# track.
set macro_width 8.36
set macro_height 28.0
set pitch 18.414
set site 0.054
set track 0.048

set block [ord::get_db_block]
set core_x [ord::dbu_to_microns [lindex [[lindex [$block getRows] 0] getOrigin] 0]]
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] eq "fakeregfile_64x64" } {
    lappend macros [$inst getName]
  }
}
if { [llength $macros] != 8 } {
  error "expected 8 regfiles, found [llength $macros]"
}

set die [$block getDieArea]
set die_width [ord::dbu_to_microns [$die dx]]
set die_height [ord::dbu_to_microns [$die dy]]
set row_width [expr { 7 * $pitch + $macro_width }]
set sites [expr { round((($die_width - $row_width) / 2 - $core_x) / $site) }]
set x [expr { $core_x + $sites * $site }]
set y [expr { $track * round(($die_height - $macro_height) / 2 / $track) }]

foreach name [lsort -dictionary $macros] {
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  puts [format "placed %s at %.3f %.3f" $name $x $y]
  set x [expr { $x + $pitch }]
}
