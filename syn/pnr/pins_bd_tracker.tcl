# The P1 lookup of every bank runs from lookup.addr through a compare with
# all 64 entries to the lookup outputs within the 1,042 ps that the port
# budgets leave. Its pins, with wake.rac_filling, which reaches the same
# outputs, are packed in the middle of the bottom edge, so that the compare
# logic and the entries are placed next to them. Each core's allocation
# port, which carries the entries' release addresses, flanks them on the
# same edge, with the bits of wake.rac_served that reach its await_ack
# outputs. The bank buses take the sides, and the snoop ports and the
# shared inputs the top.

# group of a pin
proc pin_group { name } {
  if { [regexp {^lookup\[([0-9]+)\]} $name -> bank] } {
    return "lookup $bank"
  }
  if { [regexp {^wake\.rac_filling} $name] } {
    return filling
  }
  if { [regexp {^alloc\.([a-z_]+)\[([0-9]+)\]$} $name -> field index] } {
    set bits [dict get {valid 1 req 48 busy 8 await_ack 8 rel_main 8 rel_addr 320} $field]
    return "alloc [expr { $index / $bits }]"
  }
  if { [regexp {^wake\.rac_served\[([0-9]+)\]$} $name -> entry] } {
    return "alloc [expr { $entry / 8 }]"
  }
  if { [regexp {^(evt|done|replay)\[([0-9]+)\]} $name -> bus bank] } {
    return "bank $bank"
  }
  if { [regexp {^(snp|srsp)\[([0-9]+)\]} $name -> bus core] } {
    return "core $core"
  }
  return shared
}

set group_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  if { [$bterm getSigType] in {POWER GROUND} } {
    continue
  }
  set name [$bterm getName]
  dict lappend group_pins [pin_group [string map {\\ {}} $name]] $name
}

# counter-clockwise from the lower left corner
set order [concat \
  [lmap core {0 1 2 3} { list alloc $core }] \
  {{lookup 0} {lookup 1} filling {lookup 2} {lookup 3}} \
  [lmap core {4 5 6 7} { list alloc $core }] \
  {{bank 2} {bank 3}} \
  [lmap core {7 6 5 4} { list core $core }] \
  shared \
  [lmap core {3 2 1 0} { list core $core }] \
  {{bank 1} {bank 0}}]
set packed {{lookup 0} {lookup 1} filling {lookup 2} {lookup 3}}

# Slots are two tracks (0.096 um) apart. The lookup takes a pin every
# 0.1 um, and the other groups share what is left of the edges evenly. No
# pin is placed within 5 um of a corner, where the pin placer keeps slots
# free.
set packed_pitch 0.1
set corner 5.0
set die [[ord::get_db_block] getDieArea]
set side [ord::dbu_to_microns [$die dx]]
set span [expr { $side - 2 * $corner }]
set perimeter [expr { 4 * $span }]

set packed_count 0
set total 0
foreach group $order {
  set count [llength [dict get $group_pins $group]]
  incr total $count
  if { $group in $packed } {
    incr packed_count $count
  }
}
set pitch [expr { ($perimeter - $packed_count * $packed_pitch) / ($total - $packed_count) }]
puts [format "pin pitch %.4f um, lookup %.4f um" $pitch $packed_pitch]

set lengths {}
foreach group $order {
  set step [expr { $group in $packed ? $packed_pitch : $pitch }]
  dict set lengths $group [expr { [llength [dict get $group_pins $group]] * $step }]
}

# start so that the lookup is centred on the bottom edge
set before 0.0
foreach group $order {
  if { $group eq [lindex $packed 0] } {
    break
  }
  set before [expr { $before + [dict get $lengths $group] }]
}
set lookup_length 0.0
foreach group $packed {
  set lookup_length [expr { $lookup_length + [dict get $lengths $group] }]
}
set start [expr { $span / 2 - $lookup_length / 2 - $before }]

# region of a stretch of the perimeter that lies on one edge
proc edge_region { from to span corner } {
  set turn [expr { int(floor(($from + 1e-6) / $span)) }]
  set edge [expr { $turn % 4 }]
  set low [expr { max(0.0, $from - $turn * $span) }]
  set high [expr { min($span, $to - $turn * $span) }]
  if { $edge >= 2 } {
    lassign [list [expr { $span - $high }] [expr { $span - $low }]] low high
  }
  set name [lindex {bottom right top left} $edge]
  return [format "%s:%.3f-%.3f" $name [expr { $corner + $low }] [expr { $corner + $high }]]
}

# Each group is cut at the corners, and its pins are shared between the
# pieces by length. A piece under 2 um is dropped, and the others take its
# pins.
set position $start
foreach group $order {
  set names [lsort -dictionary [dict get $group_pins $group]]
  set end [expr { $position + [dict get $lengths $group] }]
  set pieces {}
  set from $position
  while { $from < $end - 1e-6 } {
    set to [expr { min($end, (floor($from / $span + 1e-9) + 1) * $span) }]
    lappend pieces [list $from $to]
    set from $to
  }
  set kept {}
  foreach piece $pieces {
    if { [lindex $piece 1] - [lindex $piece 0] >= 2.0 || [llength $pieces] == 1 } {
      lappend kept $piece
    }
  }
  set kept_length 0.0
  foreach piece $kept {
    set kept_length [expr { $kept_length + [lindex $piece 1] - [lindex $piece 0] }]
  }

  set first 0
  foreach piece $kept {
    lassign $piece from to
    if { $piece eq [lindex $kept end] } {
      set count [expr { [llength $names] - $first }]
    } else {
      set count [expr { round([llength $names] * ($to - $from) / $kept_length) }]
    }
    set region [edge_region $from $to $span $corner]
    puts "pins of $group on $region: $count"
    set_io_pin_constraint -pin_names [lrange $names $first [expr { $first + $count - 1 }]] \
      -region $region
    incr first $count
  }
  set position $end
}
