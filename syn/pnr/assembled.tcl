proc setting {name} {
  if { ![info exists ::env($name)] || [string trim $::env($name)] eq "" } {
    puts "assembled timing failed: $name is not set"
    exit 1
  }
  return $::env($name)
}

proc fail {message} {
  puts "assembled timing failed: $message"
  exit 1
}

set corners [setting PNR_CORNERS]
set signoff [expr { [setting ASSEMBLED_SIGNOFF] == 1 }]
set out [setting ASSEMBLED_OUT]
file mkdir $out

# every corner's libraries; the design links to the first corner's cells
set read_files {}
foreach corner $corners {
  foreach file [setting ${corner}_LIB_FILES] {
    if { [lsearch -exact $read_files $file] < 0 } {
      read_liberty $file
      lappend read_files $file
    }
  }
}

# the top's own glue, with each unit as an instance of its own netlist
read_verilog [setting ASSEMBLED_TOP_NETLIST]
foreach file [setting ASSEMBLED_NETLISTS] {
  if { ![file exists $file] } {
    fail "no netlist $file"
  }
  read_verilog $file
}
if { ![link_design -hier -no_black_boxes bd_l2] } {
  fail "the design does not link"
}

# parasitics of each unit, on every instance of it
set units {}
foreach {module spef} [setting ASSEMBLED_PARASITICS] {
  set instances [get_cells -quiet -filter "ref_name == $module" *]
  if { [llength $instances] == 0 } {
    fail "no instance of $module"
  }
  foreach instance $instances {
    lappend units $instance
    if { $spef ne "-" } {
      if { ![file exists $spef] } {
        fail "no parasitics $spef"
      }
      read_spef -path [get_full_name $instance] $spef
    }
  }
}
if { [llength $units] != [setting ASSEMBLED_INSTANCES] } {
  fail "[llength $units] unit instances, not [setting ASSEMBLED_INSTANCES]"
}

# A connection of the glue to a port that a unit lacks only warns at the
# link, and leaves a net without driver or a unit input without net.
foreach net [get_nets *] {
  set drivers [llength [get_pins -quiet -of_objects $net -filter "direction == output"]]
  incr drivers [llength [get_ports -quiet -of_objects $net -filter "direction == input"]]
  set loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
  incr loads [llength [get_ports -quiet -of_objects $net -filter "direction == output"]]
  if { $loads > 0 && $drivers == 0 } {
    fail "nothing drives [get_full_name $net]"
  }
}
foreach instance $units {
  foreach pin [get_pins -of_objects $instance -filter "direction == input"] {
    if { [llength [get_nets -quiet -of_objects $pin]] == 0 } {
      fail "[get_full_name $pin] is not connected"
    }
  }
}

# Each net of the top but the clock gets the lumped wire of the constraints'
# port load on top of the wire that the units' parasitics give it. The net is
# then timed as one lumped capacitance.
set clock_net [get_nets -of_objects [get_ports clk]]
set scene [sta::cmd_scene]
set top_nets {}
foreach net [get_nets *] {
  if { [get_full_name $net] ne [get_full_name $clock_net] } {
    lappend top_nets $net [sta::capacitance_sta_ui [$net wire_capacitance $scene max]]
  }
}

foreach corner $corners {
  read_sdc -mode $corner [setting SDC_FILE]
  define_scene $corner -mode $corner -liberty [setting ${corner}_LIB_FILES]
}
if { ![info exists port_wire] } {
  fail "the constraints give no port wire"
}
set top_wire $port_wire

foreach corner $corners {
  set_mode $corner
  foreach {net wire} $top_nets {
    set_load [expr { $wire + $top_wire }] $net
  }
  if { $signoff } {
    set_propagated_clock [all_clocks]
    source [setting ASSEMBLED_PORT_CLOCKS]
  }
}
set_mode [lindex $corners 0]

puts "units [llength $units], cells [llength [get_cells -hier *]], top nets [expr { [llength $top_nets] / 2 }]"
puts [format "top wire %.2f fF added to each top net" $top_wire]
if { $signoff } {
  puts "clock propagated through each unit's own tree"
} else {
  puts "estimate, not sign-off: ideal clock, units without a layout timed from their synthesis without wires"
}
report_parasitic_annotation

# paths that enter a unit from another unit or from the top's own cells
set unit_inputs {}
foreach instance $units {
  foreach pin [get_pins -of_objects $instance -filter "direction == input"] {
    if { [get_full_name [get_nets -of_objects $pin]] ne [get_full_name $clock_net] } {
      lappend unit_inputs $pin
    }
  }
}
# paths launched and captured by the clock of the mode of the corner
proc between {corner} {
  set_mode $corner
  return [list -from [get_clocks clk] -through $::unit_inputs -to [get_clocks clk]]
}

# a slack past 1e20 stands for no path
proc figure {value what} {
  if { ![string is double -strict $value] || abs($value) > 1e20 } {
    fail "no figure for $what ($value)"
  }
  return $value
}

set failures {}
puts [format "\n%-8s %10s %10s %10s %10s" corner setup_ws setup_tns hold_ws hold_tns]
foreach corner $corners {
  set setup [figure [worst_slack -max -scene $corner] "setup at $corner"]
  set hold [figure [worst_slack -min -scene $corner] "hold at $corner"]
  set setup_total [figure [total_negative_slack -max -scene $corner] "setup at $corner"]
  set hold_total [figure [total_negative_slack -min -scene $corner] "hold at $corner"]
  puts [format "%-8s %10.1f %10.1f %10.1f %10.1f" $corner $setup $setup_total $hold $hold_total]
  if { $setup < 0 } {
    lappend failures "setup at $corner"
  }
  if { $hold < 0 } {
    lappend failures "hold at $corner"
  }
}

# worst path of each pair of units, among the worst paths to each end
proc owner {pin} {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if { $slash < 0 } {
    return top
  }
  return [string range $name 0 [expr { $slash - 1 }]]
}

puts [format "\n%-6s %-5s %9s  %-40s %s" corner check slack units "start -> end"]
foreach corner $corners {
  foreach check {max min} {
    set ends [find_timing_paths -path_delay $check -scene $corner {*}[between $corner] \
      -group_path_count [setting ASSEMBLED_PATHS] -endpoint_path_count 1 -sort_by_slack]
    if { [llength $ends] == 0 } {
      fail "no path between units at $corner"
    }
    set pairs {}
    foreach end $ends {
      set start [get_property $end startpoint]
      set finish [get_property $end endpoint]
      set pair "[owner $start] -> [owner $finish]"
      if { ![dict exists $pairs $pair] } {
        set slack [figure [get_property $end slack] "a path $pair at $corner"]
        dict set pairs $pair [list $slack [get_full_name $start] [get_full_name $finish]]
      }
    }
    foreach pair [dict keys $pairs] {
      lassign [dict get $pairs $pair] slack start finish
      puts [format "%-6s %-5s %9.1f  %-40s %s -> %s" $corner \
        [expr { $check eq "max" ? "setup" : "hold" }] $slack $pair $start $finish]
    }
  }
}

foreach corner $corners {
  foreach check {max min} {
    set name [expr { $check eq "max" ? "setup" : "hold" }]
    report_checks -path_delay $check -scene $corner {*}[between $corner] -fields {capacitance slew} \
      -format full_clock_expanded > $out/between_${name}_$corner.txt
    report_checks -path_delay $check -scene $corner -group_path_count 200 -format short \
      > $out/worst_${name}_$corner.txt
    puts "\nworst $name path at $corner"
    report_checks -path_delay $check -scene $corner -fields {capacitance slew} -format full_clock_expanded
    puts "\nworst $name path between units at $corner"
    report_checks -path_delay $check -scene $corner {*}[between $corner] -format full_clock_expanded
  }
}

if { [llength $failures] > 0 } {
  if { $signoff } {
    puts "assembled timing failed: [join $failures {, }]"
  } else {
    puts "assembled estimate, which is not sign-off, failed: [join $failures {, }]"
  }
  exit 1
}
if { $signoff } {
  puts "assembled timing passed"
} else {
  puts "assembled estimate passed, which is not sign-off"
}
