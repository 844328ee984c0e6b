source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
foreach corner $::env(PNR_CORNERS) {
  set_mode $corner
  set_propagated_clock [all_clocks]
}

set failures {}

# timing at each corner
puts [format "%-8s %10s %10s %10s %10s" corner setup_ws setup_tns hold_ws hold_tns]
foreach corner $::env(PNR_CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  set setup_total [total_negative_slack -max -corner $corner]
  set hold_total [total_negative_slack -min -corner $corner]
  # a corner with no timed path gives no figure, which must not pass
  foreach value [list $setup $hold $setup_total $hold_total] {
    if { ![string is double -strict $value] || abs($value) > 1e6 } {
      puts "sign-off failed: no timing figure at $corner ($value)"
      exit 1
    }
  }
  puts [format "%-8s %10.1f %10.1f %10.1f %10.1f" $corner \
    $setup $setup_total $hold $hold_total]
  if { $setup < 0 } {
    lappend failures "setup at $corner"
  }
  if { $hold < 0 } {
    lappend failures "hold at $corner"
  }
}

foreach corner $::env(PNR_CORNERS) {
  puts "\nworst setup path at $corner"
  report_checks -path_delay max -corner $corner -format end -group_path_count 5
  puts "\nworst hold path at $corner"
  report_checks -path_delay min -corner $corner -format end -group_path_count 5
}

# routing
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  lappend failures "no router DRC report"
  set violations -1
} else {
  set channel [open $drc_file r]
  set text [read $channel]
  close $channel
  set violations [regexp -all -line {^\s*violation type:} $text]
  if { $violations == 0 && [string trim $text] ne "" } {
    lappend failures "router DRC report not understood"
  }
}

puts "\nunrouted nets $unrouted"
puts "router DRC violations $violations"
# cells without fillers, taps and decaps, and macros apart
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]] } {
    incr cells
  }
}
puts "cells $cells"
puts "macros $macros"
puts "core area [format %.1f [expr { [ord::dbu_to_microns 1] ** 2 * [[$block getCoreArea] area] }]] um2"

if { $unrouted > 0 } {
  lappend failures "unrouted nets"
}
if { $violations != 0 } {
  lappend failures "router DRC"
}
if { [llength $failures] > 0 } {
  puts "sign-off failed: [join $failures {, }]"
  exit 1
}
puts "sign-off passed"
