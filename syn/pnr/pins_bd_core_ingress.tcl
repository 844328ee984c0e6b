# Each core's pins lie together, so that its logic is placed in one spot. The
# request side, whose tracker status reaches the bank request outputs within
# the cycle, takes the middle of the bottom edge, with the bank request
# outputs at its centre. The write-back and event buses and the shared inputs
# take the middle of the top edge, and each core's snoop response pins take a
# stretch of the other edges.

# side and bits a core of each bus that is split by core
set core_buses {
  trk_alloc.rel_addr {status 320}
  trk_alloc.busy {status 8}
  trk_alloc.await_ack {status 8}
  trk_alloc.rel_main {status 8}
  trk_alloc.valid {status 1}
  core_req_ready {status 1}
  trk_alloc.req {request 48}
  core_req_valid {request 1}
  core_req_op {request 2}
  core_req_id {request 3}
  core_req_addr {request 46}
  core_srsp_valid {response 1}
  core_srsp_ready {response 1}
  core_srsp_op {response 2}
  core_srsp_id {response 3}
  core_srsp_tag {response 7}
  core_srsp_addr {response 46}
  core_srsp_beat {response 1}
  core_srsp_data {response 256}
  core_srsp_poison {response 1}
}

# group of each pin
set group_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if { [$bterm getSigType] in {POWER GROUND} } {
    continue
  }
  if { [regexp {^([a-z_.]+)\[([0-9]+)\]$} $name -> bus index] && [dict exists $core_buses $bus] } {
    lassign [dict get $core_buses $bus] side bits
    set group "$side [expr {$index / $bits}]"
  } elseif { [regexp {^srsp_(trk|fwd)\\?\[([0-9]+)} $name -> kind core] } {
    set group "response $core"
  } elseif { [regexp {^(req_out|init\.ports_open)} $name] } {
    set group banks
  } else {
    set group shared
  }
  dict lappend group_pins $group $name
}

# order around the die, counter-clockwise from the lower left corner
set order [concat \
  [lmap core {0 1 2 3} { list request $core }] \
  [lmap core {0 1 2 3} { list status $core }] \
  banks \
  [lmap core {4 5 6 7} { list status $core }] \
  [lmap core {4 5 6 7} { list request $core }] \
  [lmap core {4 5 6 7} { list response $core }] \
  shared \
  [lmap core {3 2 1 0} { list response $core }]]

# Every group takes a length of the perimeter in proportion to its pins.
# The request side is centred on the bottom edge, with a pin every 0.1 um
# (slots are 0.096 um apart) to keep it short, and the other groups share
# the rest of the perimeter evenly.
set request_pitch 0.1
set die [[ord::get_db_block] getDieArea]
set width [ord::dbu_to_microns [$die dx]]
set height [ord::dbu_to_microns [$die dy]]
set perimeter [expr {2 * ($width + $height)}]
set request_side 0
set others 0
foreach group $order {
  if { [regexp {^(request|status|banks)} $group] } {
    incr request_side [llength [dict get $group_pins $group]]
  } else {
    incr others [llength [dict get $group_pins $group]]
  }
}
set other_pitch [expr {($perimeter - $request_side * $request_pitch) / $others}]
set start [expr {($width - $request_side * $request_pitch) / 2}]

# edge, offset along it and perimeter position of its end, for a perimeter
# position
proc edge_at { position width height } {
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

# A stretch that turns a corner is cut in two, and a piece under 10 um goes
# to the other piece, since the corners take some of its slots.
set position $start
foreach group $order {
  set names [lsort -dictionary [dict get $group_pins $group]]
  set pitch [expr {[regexp {^(request|status|banks)} $group] ? $request_pitch : $other_pitch}]
  set group_end [expr {$position + [llength $names] * $pitch}]
  set pieces {}
  set from $position
  while { $from < $group_end - 1e-6 } {
    set edge_end [lindex [edge_at [expr {$from + 1e-6}] $width $height] 2]
    set piece_end [expr {min($group_end, $edge_end)}]
    if { $piece_end - $from >= 10.0 || $from == $position && $piece_end == $group_end } {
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
    lassign [edge_at [expr {$from + 1e-6}] $width $height] edge low
    set high [lindex [edge_at [expr {$to - 1e-6}] $width $height] 1]
    if { $low > $high } {
      lassign [list $high $low] low high
    }
    set region [format "%s:%.2f-%.2f" $edge $low $high]
    puts "pins of $group on $region: $count"
    set_io_pin_constraint -pin_names [lrange $names $first [expr {$first + $count - 1}]] \
      -region $region
    incr first $count
  }
  set position $group_end
}
