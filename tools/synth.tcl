proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

# file list as the simulators read it: -f, -I, +incdir+, +define+ and sources
proc read_file_list {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel

  set includes {}
  set defines {}
  set sources {}
  set nested 0
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      if {$nested} {
        lassign [read_file_list $word] more_includes more_defines more_sources
        lappend includes {*}$more_includes
        lappend defines {*}$more_defines
        lappend sources {*}$more_sources
        set nested 0
      } elseif {$word eq "-f"} {
        set nested 1
      } elseif {[regexp {^-I(.+)$} $word -> folder]} {
        lappend includes $folder
      } elseif {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
        foreach folder [split [string trimright $folders +] +] {
          lappend includes $folder
        }
      } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
        foreach name [split [string trimright $names +] +] {
          lappend defines $name
        }
      } elseif {[string match {[-+]*} $word]} {
        error "synth.tcl: $path: option '$word' is not understood"
      } else {
        lappend sources $word
      }
    }
  }
  return [list $includes $defines $sources]
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
lassign [read_file_list [setting SYNTH_FILES]] includes defines sources
file mkdir $out

set_thread_count [setting SYNTH_THREADS]

# standard cells first, as the first library sets the time unit
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
foreach lib [setting SYNTH_MACRO_LIBS] {
  read_liberty $lib
}
set_dont_use [setting SYNTH_DONT_USE]

read_lef {*}[setting SYNTH_LEFS]
flow_source [setting SYNTH_RC_FILE]

# registers keep the polarity of the RTL, so that equivalence can pair them
set_design_rules -same_polarity

set options [list -top $top -ignore_assertions]
foreach folder $includes {
  lappend options -include $folder
}
foreach name $defines {
  lappend options -define $name
}
# modules left as instances, such as the units under the top's own glue
if {[info exists ::env(SYNTH_BLACKBOX)]} {
  foreach name $::env(SYNTH_BLACKBOX) {
    lappend options -blackbox $name
  }
}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach value $::env(SYNTH_PARAMS) {
    lappend options -parameter $value
  }
}
read_rtl {*}$options {*}$sources

# modules kept whole, for an equivalence check in parts
if {[info exists ::env(SYNTH_KEEP)] && [string trim $::env(SYNTH_KEEP)] ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP)
}
read_sdc [setting SYNTH_SDC]

synthesize -stages $out/stages

report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_check_types > $out/limits.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 200 -format end > $out/ends.txt

# paths from input ports to output ports, a line for each output that an
# input reaches, and the worst of them in full
set outputs [all_outputs]
set through [list -from [all_inputs -no_clocks] -to $outputs]
report_checks {*}$through -path_count [llength $outputs] -format end > $out/through.txt
report_checks {*}$through > $out/through_worst.txt

# the estimate's worst paths again, cell by cell, for their depth
set channel [open $out/estimate.txt r]
set estimate [read $channel]
close $channel
set limit [setting SYNTH_PATHS]
set count 0
close [open $out/paths.txt w]
foreach {line start end} [regexp -all -inline -line {^Path from (\S+) to (\S+):} $estimate] {
  if {$count == $limit} {
    break
  }
  report_checks -from $start -to $end >> $out/paths.txt
  incr count
}

write_netlist $out/$top.v
