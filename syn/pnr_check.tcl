# Routed layout checks at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set failures 0
proc verdict {ok text} {
  if {$ok} {
    puts "pnr: ok    $text"
  } else {
    puts "pnr: FAIL  $text"
    incr ::failures
  }
}

# Read a whole file, or an empty string if it is missing
proc file_text {path} {
  if {![file readable $path]} {
    return ""
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Count the pins and ports that a net connects
proc net_connections {net} {
  return [expr {[llength [get_pins -quiet -of_objects $net]] + [llength [get_ports -quiet -of_objects $net]]}]
}

# Read the extracted parasitics for every corner
set spef $::env(RESULTS_DIR)/6_final.spef
verdict [file exists $spef] "parasitics from extraction ($spef)"
if {[file exists $spef]} {
  foreach corner $::env(CORNERS) {
    read_spef -corner $corner $spef
  }
}
set_propagated_clock [all_clocks]

# Check that every driver of a connected net has extracted parasitics
# Outputs that drive nothing, such as an unused adder carry, have no wire and are left out.
set annotation_report $::env(REPORTS_DIR)/pnr_check_annotation.rpt
report_parasitic_annotation -report_unannotated > $annotation_report
set sections 0
set unannotated 0
set unparsed 0
foreach line [split [file_text $annotation_report] "\n"] {
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[regexp {^Found [0-9]+ (partially )?unannotated drivers\.$} $line]} {
    incr sections
    continue
  }
  set driver [get_pins -quiet $line]
  if {[llength $driver] == 0} {
    set driver [get_ports -quiet $line]
  }
  if {[llength $driver] == 0} {
    puts "pnr: unparsed line in $annotation_report: $line"
    incr unparsed
    continue
  }
  set net [get_nets -quiet -of_objects $driver]
  if {[llength $net] > 0 && [net_connections $net] >= 2} {
    if {[incr unannotated] <= 5} {
      puts "pnr: no parasitics on the net of $line"
    }
  }
}
verdict [expr {$sections == 2 && $unparsed == 0 && $unannotated == 0}] \
  "$unannotated connected drivers without parasitics ($sections of 2 report sections, $unparsed lines unparsed)"

# Count the nets that carry no routing
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
verdict [expr {$signal_nets > 0 && $unrouted == 0}] "$unrouted of $signal_nets signal nets unrouted"

# Read the router's own violation counts
# Violations that the router leaves out of its count are added, and the marker report must agree.
set route_metrics [file_text $::env(LOG_DIR)/5_2_route.json]
set drc_errors unknown
if {[regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} $route_metrics -> counted]} {
  set drc_errors $counted
  if {[regexp {"detailedroute__route__drc_errors_not_counted":\s*([0-9]+)} $route_metrics -> uncounted]} {
    incr drc_errors $uncounted
  }
}
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_markers unknown
if {[file exists $drc_report]} {
  set drc_text [file_text $drc_report]
  set drc_markers [regexp -all -line {^\s*violation type:} $drc_text]
  if {$drc_markers == 0 && [string trim $drc_text] ne ""} {
    set drc_markers unparsed
  }
}
verdict [expr {$drc_errors eq "0" && $drc_markers eq "0"}] \
  "router DRC violations: $drc_errors, markers in the route report: $drc_markers"

# Time setup and hold at each corner
# A slack beyond a microsecond means that no path was timed.
foreach corner $::env(CORNERS) {
  foreach {check label} {max setup min hold} {
    set slack [worst_slack -$check -corner $corner]
    set timed [expr {[string is double -strict $slack] && abs($slack) < 1.0e6}]
    if {$timed} {
      verdict [expr {$slack >= 0}] [format "%s slack at %s: %.1f ps" $label $corner $slack]
    } else {
      verdict 0 "$label slack at $corner: no timed path ($slack)"
    }
  }
}

# Time recovery and removal at each corner
# The checks above include them. They are printed apart, so that the synchronized reset is seen
# to be timed.
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check label} {max recovery min removal} {
    set ends [find_timing_paths -path_delay $check -to $async_pins -corner $corner -group_path_count 1]
    if {[llength $ends] == 0} {
      verdict 0 "$label slack at $corner: no timed path"
      continue
    }
    set slack [get_property [lindex $ends 0] slack]
    verdict [expr {$slack >= 0}] [format "%s slack at %s: %.1f ps" $label $corner $slack]
  }
}

# Check slews and loads at either corner
set violators [sta::max_slew_violation_count]
verdict [expr {$violators == 0}] "max slew violations: $violators"
set violators [sta::max_capacitance_violation_count]
verdict [expr {$violators == 0}] "max capacitance violations: $violators"

# Print the cell count and the utilisation of the core
set finish_metrics [file_text $::env(LOG_DIR)/6_report.json]
if {[regexp {"finish__design__instance__count__stdcell":\s*([0-9]+)} $finish_metrics -> cells]
    && [regexp {"finish__design__instance__utilization":\s*([0-9.eE+-]+)} $finish_metrics -> utilisation]} {
  puts [format "pnr: info  %d cells, utilisation %.1f %%" $cells [expr {100.0 * $utilisation}]]
} else {
  verdict 0 "cell count or utilisation missing from 6_report.json"
}

# Write the worst paths of each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay min_max -format full_clock_expanded -corner $corner \
    > $::env(REPORTS_DIR)/pnr_check_[string tolower $corner].rpt
}

puts "pnr: [expr {$failures == 0 ? 1 : 0}] passed, [expr {$failures == 0 ? 0 : 1}] failed"
exit [expr {$failures == 0 ? 0 : 1}]
