# The P1 lookup of every bank runs from lookup.addr through a compare with
# all 64 entries to the lookup outputs within the 1,042 ps that the port
# budgets leave. Its pins, with wake.rac_filling, which reaches the same
# outputs, are packed in the middle of the bottom edge, so that the compare
# logic and the entries are placed next to them. Each core's allocation
# port, which carries the entries' release addresses, flanks them on the
# same edge, with the bits of wake.rac_served that reach its await_ack
# outputs. The bank buses take the sides, and the snoop ports and the
# shared inputs the top.

source [file join [file dirname [info script]] pins_perimeter.tcl]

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

# Slots are two tracks (0.096 um) apart. The lookup takes a pin every
# 0.1 um in the middle of the bottom edge, and the other groups share what
# is left of the edges evenly. No pin is placed within 5 um of a corner,
# where the pin placer keeps slots free. A piece of a group under 2 um,
# where the group turns a corner, is dropped, and the others take its pins.
set pitches {}
foreach group {{lookup 0} {lookup 1} filling {lookup 2} {lookup 3}} {
  dict set pitches $group 0.1
}
place_perimeter_pins $group_pins $order $pitches -corner 5.0 -min_piece 2.0 -digits 3
