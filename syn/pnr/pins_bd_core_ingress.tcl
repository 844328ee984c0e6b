# Each core's pins lie together, so that its logic is placed in one spot. The
# request side, whose tracker status reaches the bank request outputs within
# the cycle, takes the middle of the bottom edge, with the bank request
# outputs at its centre. The write-back and event buses and the shared inputs
# take the middle of the top edge, and each core's snoop response pins take a
# stretch of the other edges.

source [file join [file dirname [info script]] pins_perimeter.tcl]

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

# The request side is centred on the bottom edge, with a pin every 0.1 um
# (slots are 0.096 um apart) to keep it short, and the other groups share
# the rest of the perimeter evenly. A stretch that turns a corner is cut in
# two, and a piece under 10 um goes to the other piece, since the corners
# take some of its slots.
set pitches {}
foreach group $order {
  if { [regexp {^(request|status|banks)} $group] } {
    dict set pitches $group 0.1
  }
}
place_perimeter_pins $group_pins $order $pitches -min_piece 10.0 -digits 2
