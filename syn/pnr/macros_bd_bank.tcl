# Every macro of the bank has its pins on its left edge (R0), so each pair
# is set back to back, R0 then MY, with both pin edges facing out into a
# channel. The data arrays take a band of 15 columns at the top (row 0) and
# at the bottom (row 1), with the columns of both rows in line. The tag
# arrays and the directory regfiles sit on one line across the middle band,
# where the logic is placed. No orientation is flipped about the x axis,
# which would put the pins half a track off the M4 grid.
set die_width 660.0
set die_height 660.0
set margin 60.0
set gap 0.5

set data_width 20.33
set data_height 166.6
set data_channel 20.0

set tag_width 33.25
set tag_height 84.0
set dir_width 8.36
set dir_height 33.6

proc macro_inst { wanted } {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    set name [string map {\\ {}} [$inst getName]]
    if { $name eq $wanted } {
      lappend found [$inst getName]
    }
  }
  if { [llength $found] != 1 } {
    error "macro $wanted matches [llength $found] instances"
  }
  return [lindex $found 0]
}

proc place_pair { left right x y width } {
  global gap
  place_macro -macro_name $left -location [list $x $y] -orientation R0
  place_macro -macro_name $right -location [list [expr { $x + $width + $gap }] $y] \
    -orientation MY
}

# data arrays
set pair_width [expr { 2 * $data_width + $gap }]
set band_width [expr { 8 * $data_channel + 7 * $pair_width + $data_width }]
set band_x [expr { ($die_width - $band_width) / 2 }]
set band_y(0) [expr { $die_height - $margin - $data_height }]
set band_y(1) $margin

foreach row {0 1} {
  set data "u_back.u_data.u_ram.g_tiles.g_row\[$row\].g_col\[%d\].g_m.u_macro"
  set x [expr { $band_x + $data_channel }]
  for { set column 0 } { $column < 14 } { incr column 2 } {
    place_pair [macro_inst [format $data $column]] \
      [macro_inst [format $data [expr { $column + 1 }]]] $x $band_y($row) $data_width
    set x [expr { $x + $pair_width + $data_channel }]
  }
  place_macro -macro_name [macro_inst [format $data 14]] \
    -location [list $x $band_y($row)] -orientation R0
}

# tag arrays and directory regfiles, in groups of two with equal channels
set dir "u_front.u_dir.u_ram.g_tiles.g_row\[%d\].g_col\[%d\].g_m.u_macro"
set tag "u_front.u_tags.u_ram.g_tiles.g_row\[0\].g_col\[%d\].g_m.u_macro"
set middle_y [expr { $die_height / 2 }]
set groups [list \
  [list dir 0] [list dir 1] [list tag 0] [list dir 2] [list dir 3]]
set groups_width [expr { 4 * (2 * $dir_width + $gap) + 2 * $tag_width + $gap }]
set middle_channel [expr { ($band_width - $groups_width) / 6 }]

set x [expr { $band_x + $middle_channel }]
foreach group $groups {
  lassign $group kind column
  if { $kind eq "tag" } {
    set y [expr { $middle_y - $tag_height / 2 }]
    place_pair [macro_inst [format $tag 0]] [macro_inst [format $tag 1]] \
      $x $y $tag_width
    set x [expr { $x + 2 * $tag_width + $gap + $middle_channel }]
  } else {
    set y [expr { $middle_y - $dir_height / 2 }]
    place_pair [macro_inst [format $dir 0 $column]] [macro_inst [format $dir 1 $column]] \
      $x $y $dir_width
    set x [expr { $x + 2 * $dir_width + $gap + $middle_channel }]
  }
}
