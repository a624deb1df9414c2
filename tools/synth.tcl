# Synthesis of one top at the slow corner

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

# Expand a file list, following nested -f lines
proc list_sources {flist} {
  set sources {}
  set channel [open $flist r]
  set words [regsub -all -line {(//|#).*$} [read $channel] ""]
  close $channel
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      set sources [concat $sources [list_sources [lindex $words $index]]]
    } else {
      lappend sources $word
    }
    incr index
  }
  return $sources
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out

# Read the cells
# The first library sets the time unit, so the macro libraries come last.
puts "synth: reading libraries"
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
set_dont_use [setting SYNTH_DONT_USE]
set_thread_count [setting SYNTH_THREADS]

# Read the design
set sources {}
foreach flist [setting SYNTH_FLISTS] {
  set sources [concat $sources [list_sources $flist]]
}
puts "synth: reading [llength $sources] sources for $top"
read_rtl -top $top {*}$sources
set_design_rules -same_polarity
set_reset_inputs rst_ni

# Constrain and build
puts "synth: constraints [setting SYNTH_SDC]"
read_sdc [setting SYNTH_SDC]

# Write the equivalence reference from the same reading of the sources
write_reference -findings $out/ref.findings $out/ref.v

# Build for the clock, or for the shortest period under SYNTH_GOAL=speed
set goal balanced
if {[info exists ::env(SYNTH_GOAL)] && $::env(SYNTH_GOAL) ne ""} {
  set goal $::env(SYNTH_GOAL)
}
puts "synth: building $top, goal $goal"
synthesize -goal $goal -stages $out/stages

# Report the results
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_cell_usage > $out/cells.txt
write_netlist $out/$top.v
report_results
puts "synth: worst setup slack under ideal clocks [format %.1f [worst_slack -max]] ps"
puts "synth: netlist $out/$top.v"
