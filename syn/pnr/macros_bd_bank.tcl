# Every macro has its pins on its left edge, so macros go in back-to-back
# pairs, R0 then MY, with each pin edge facing a channel. No macro is
# flipped about the x axis, which would put its pins half a track off the M4
# grid.
set die_size 660.0
set margin_x 40.0
set margin_y 30.0
set gap 0.5

set data_width 20.33
set data_height 166.6
set data_channel 12.0
set tag_width 33.25
set tag_height 84.0
set dir_width 8.36
set dir_height 33.6
set middle_channel 40.0

proc macro_inst { wanted } {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if { [string map {\\ {}} [$inst getName]] eq $wanted } {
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

# data arrays in the four corners, leaving a cross for the logic
set data "u_back.u_data.u_ram.g_tiles.g_row\[%d\].g_col\[%d\].g_m.u_macro"
set pair_width [expr { 2 * $data_width + $gap }]
set right_width [expr { 3 * ($pair_width + $data_channel) + $data_width }]
set block_x(0) $margin_x
set block_x(8) [expr { $die_size - $margin_x - $right_width }]
set block_y(0) [expr { $die_size - $margin_y - $data_height }]
set block_y(1) $margin_y

foreach row {0 1} {
  foreach { first last } {0 7 8 14} {
    set x $block_x($first)
    for { set column $first } { $column <= $last } { incr column 2 } {
      if { $column == $last } {
        place_macro -macro_name [macro_inst [format $data $row $column]] \
          -location [list $x $block_y($row)] -orientation R0
      } else {
        place_pair [macro_inst [format $data $row $column]] \
          [macro_inst [format $data $row [expr { $column + 1 }]]] \
          $x $block_y($row) $data_width
      }
      set x [expr { $x + $pair_width + $data_channel }]
    }
  }
}

# tag arrays and directory regfiles on one line across the middle
set dir "u_front.u_dir.u_ram.g_tiles.g_row\[%d\].g_col\[%d\].g_m.u_macro"
set tag "u_front.u_tags.u_ram.g_tiles.g_row\[0\].g_col\[%d\].g_m.u_macro"
set dir_pair [expr { 2 * $dir_width + $gap }]
set tag_pair [expr { 2 * $tag_width + $gap }]
set line_width [expr { 4 * $dir_pair + $tag_pair + 4 * $middle_channel }]
set middle_x [expr { ($block_x(0) + $pair_width * 4 + $data_channel * 3 + $block_x(8)) / 2 }]
set middle_y [expr { $die_size / 2 }]

set x [expr { $middle_x - $line_width / 2 }]
foreach column {0 1 tag 2 3} {
  if { $column eq "tag" } {
    place_pair [macro_inst [format $tag 0]] [macro_inst [format $tag 1]] \
      $x [expr { $middle_y - $tag_height / 2 }] $tag_width
    set x [expr { $x + $tag_pair + $middle_channel }]
  } else {
    place_pair [macro_inst [format $dir 0 $column]] [macro_inst [format $dir 1 $column]] \
      $x [expr { $middle_y - $dir_height / 2 }] $dir_width
    set x [expr { $x + $dir_pair + $middle_channel }]
  }
}

# The M4 obstruction of the directory regfile starts 0.1 um inside its pin
# edge, and the router landed vias from M5 on its pins and ran M4 between
# its supply straps, which start at 0.048 um. Blocking M5 over each pin
# column, and M4 from the straps' ends, leaves access on M4 from the channel
# alone, as on the other macros.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set edge [ord::microns_to_dbu 0.1]
set straps [ord::microns_to_dbu 0.048]
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] ne "fakeregfile_128x64" } {
    continue
  }
  set box [$inst getBBox]
  foreach { layer from } [list M5 0 M4 $straps] {
    if { [$inst getOrient] eq "MY" } {
      set left [expr { [$box xMax] - $edge }]
      set right [expr { [$box xMax] - $from }]
    } else {
      set left [expr { [$box xMin] + $from }]
      set right [expr { [$box xMin] + $edge }]
    }
    odb::dbObstruction_create $block [$tech findLayer $layer] \
      $left [$box yMin] $right [$box yMax]
  }
}
