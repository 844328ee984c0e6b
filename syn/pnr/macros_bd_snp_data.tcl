# Each regfile stands 30 um inside the edge that holds the pins of its
# slice, with its pin edge towards them: on the bottom and top edges a
# back-to-back pair on the middle line, R0 for the slice on the left and MY
# for the one on the right, and on the sides one regfile centred on each
# half edge. No regfile is flipped about the x axis, which would put its pins
# half a track off the M4 grid.
set die_size [ord::dbu_to_microns [[[ord::get_db_block] getDieArea] dx]]
set inset 30.0
set corner 5.0
set gap 0.5
set width 8.36
set height 28.0

set half [expr { ($die_size - 2 * $corner) / 2 }]
set lower_y [expr { $corner + $half / 2 - $height / 2 }]
set upper_y [expr { $corner + 3 * $half / 2 - $height / 2 }]
set pair_x [expr { $die_size / 2 - $width - $gap / 2 }]
set right_x [expr { $die_size - $inset - $width }]
set top_y [expr { $die_size - $inset - $height }]

# slice: x, y and orientation, in the order of the pin script
set places [dict create \
  0 [list $pair_x $inset R0] \
  1 [list [expr { $pair_x + $width + $gap }] $inset MY] \
  2 [list $right_x $lower_y MY] \
  3 [list $right_x $upper_y MY] \
  4 [list [expr { $pair_x + $width + $gap }] $top_y MY] \
  5 [list $pair_x $top_y R0] \
  6 [list $inset $upper_y R0] \
  7 [list $inset $lower_y R0]]

# The regfile's pins lie on the M4 tracks only where its origin is a
# multiple of 0.048 um in y. x is kept on the sites of the rows.
proc on_grid { value step offset } {
  return [expr { $offset + round(($value - $offset) / $step) * $step }]
}
set row [lindex [[ord::get_db_block] getRows] 0]
set site_x [ord::dbu_to_microns [lindex [$row getOrigin] 0]]
set site_width [ord::dbu_to_microns [[$row getSite] getWidth]]

set placed {}
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp {g_col\\?\[([0-7])\\?\]} $name -> slice] } {
    error "regfile $name has no slice in its name"
  }
  if { $slice in $placed } {
    error "two regfiles of slice $slice"
  }
  lassign [dict get $places $slice] x y orientation
  set x [on_grid $x $site_width $site_x]
  set y [on_grid $y 0.048 0.0]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  puts [format "placed %s at %.3f %.3f %s" $name $x $y $orientation]
  lappend placed $slice
}
if { [llength $placed] != 8 } {
  error "expected 8 regfiles, found [llength $placed]"
}
