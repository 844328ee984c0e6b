# Places a unit's pins in groups round the die, read by the pin scripts of
# the units. Each group takes a stretch of the perimeter, the groups follow
# one another counter-clockwise from the lower left corner, and each pin takes
# its group's pitch along the stretch. A unit's script gives the data:
#
#   group_pins  the pin names of each group, as a dict
#   order       the groups in their order round the die
#   pitches     the pitch in um of each packed group, as a dict; the packed
#               groups follow one another in the order and are centred on
#               the bottom edge, and the other groups share what they leave
#               of the perimeter evenly
#   -corner     um at each end of every edge where no pin is placed (0)
#   -min_piece  a stretch that turns a corner is cut at it, and a piece
#               shorter than this gives its pins to the group's other
#               pieces, unless it is the only one (2 um)
#   -digits     decimals of the regions (3)

# edge, offset along it and perimeter position of its end, for a perimeter
# position on edges of the given lengths
proc perimeter_edge_at { position width height } {
  set turns [expr {floor($position / (2 * ($width + $height)))}]
  set base [expr {$turns * 2 * ($width + $height)}]
  set position [expr {$position - $base}]
  foreach { edge span } [list bottom $width right $height top $width left $height] {
    if { $position < $span } {
      set offset [expr {$edge in {bottom right} ? $position : $span - $position}]
      return [list $edge $offset [expr {$base + $span}]]
    }
    set position [expr {$position - $span}]
    set base [expr {$base + $span}]
  }
}

proc place_perimeter_pins { group_pins order pitches args } {
  set options [dict merge {-corner 0.0 -min_piece 2.0 -digits 3} $args]
  set corner [dict get $options -corner]
  set min_piece [dict get $options -min_piece]
  set digits [dict get $options -digits]

  # lengths of the edges between the corners' margins
  set die [[ord::get_db_block] getDieArea]
  set width [expr {[ord::dbu_to_microns [$die dx]] - 2 * $corner}]
  set height [expr {[ord::dbu_to_microns [$die dy]] - 2 * $corner}]
  set perimeter [expr {2 * ($width + $height)}]

  # the packed groups' pins by pitch, and the count of the others
  set packed {}
  set others 0
  foreach group $order {
    set count [llength [dict get $group_pins $group]]
    if { [dict exists $pitches $group] } {
      dict incr packed [dict get $pitches $group] $count
    } else {
      incr others $count
    }
  }
  set packed_length 0
  dict for { pitch count } $packed {
    set packed_length [expr {$packed_length + $count * $pitch}]
  }
  set other_pitch [expr {$others ? ($perimeter - $packed_length) / $others : 0.0}]
  puts [format "pin pitch %.4f um outside the packed groups" $other_pitch]

  # start so that the packed groups are centred on the bottom edge
  set before 0.0
  foreach group $order {
    if { [dict exists $pitches $group] } {
      break
    }
    set before [expr {$before + [llength [dict get $group_pins $group]] * $other_pitch}]
  }
  set position [expr {($width - $packed_length) / 2 - $before}]

  # Each group is cut at the corners, and its pins are shared between the
  # pieces by length.
  foreach group $order {
    set names [lsort -dictionary [dict get $group_pins $group]]
    if { [dict exists $pitches $group] } {
      set pitch [dict get $pitches $group]
    } else {
      set pitch $other_pitch
    }
    set group_end [expr {$position + [llength $names] * $pitch}]
    set pieces {}
    set from $position
    while { $from < $group_end - 1e-6 } {
      set edge_end [lindex [perimeter_edge_at [expr {$from + 1e-6}] $width $height] 2]
      set piece_end [expr {min($group_end, $edge_end)}]
      if { $piece_end - $from >= $min_piece || $from == $position && $piece_end == $group_end } {
        lappend pieces [list $from $piece_end]
      }
      set from $piece_end
    }
    set piece_length 0
    foreach piece $pieces {
      set piece_length [expr {$piece_length + [lindex $piece 1] - [lindex $piece 0]}]
    }

    set first 0
    foreach piece $pieces {
      lassign $piece from to
      set count [expr {round([llength $names] * ($to - $from) / $piece_length)}]
      if { $piece eq [lindex $pieces end] } {
        set count [expr {[llength $names] - $first}]
      }
      lassign [perimeter_edge_at [expr {$from + 1e-6}] $width $height] edge low
      set high [lindex [perimeter_edge_at [expr {$to - 1e-6}] $width $height] 1]
      if { $low > $high } {
        lassign [list $high $low] low high
      }
      set region [format "%s:%.${digits}f-%.${digits}f" $edge \
        [expr {$corner + $low}] [expr {$corner + $high}]]
      puts "pins of $group on $region: $count"
      set_io_pin_constraint -pin_names [lrange $names $first [expr {$first + $count - 1}]] \
        -region $region
      incr first $count
    }
    set position $group_end
  }
}
