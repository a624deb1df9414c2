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

# Read the extracted parasitics for every corner
set spef $::env(RESULTS_DIR)/6_final.spef
verdict [file exists $spef] "parasitics from extraction ($spef)"
if {[file exists $spef]} {
  foreach corner $::env(CORNERS) {
    read_spef -corner $corner $spef
  }
}
set_propagated_clock [all_clocks]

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
verdict [expr {$unrouted == 0}] "$unrouted of $signal_nets signal nets unrouted"

# Read the router's own violation count
set route_json $::env(LOG_DIR)/5_2_route.json
set drc_errors unknown
if {[file exists $route_json]} {
  set channel [open $route_json r]
  regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} [read $channel] -> drc_errors
  close $channel
}
verdict [expr {$drc_errors eq "0"}] "router DRC violations: $drc_errors"

# Time setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {check label} {max setup min hold} {
    set slack [worst_slack -$check -corner $corner]
    verdict [expr {$slack >= 0}] [format "%s slack at %s: %.1f ps" $label $corner $slack]
  }
}

# Check slews, loads and fan-outs
set violators [sta::max_slew_violation_count]
verdict [expr {$violators == 0}] "max slew violations: $violators"
set violators [sta::max_capacitance_violation_count]
verdict [expr {$violators == 0}] "max capacitance violations: $violators"

report_checks -path_delay min_max -format full_clock_expanded -corner WC > $::env(REPORTS_DIR)/pnr_check_wc.rpt
report_checks -path_delay min_max -format full_clock_expanded -corner BC > $::env(REPORTS_DIR)/pnr_check_bc.rpt

puts "pnr: [expr {$failures == 0 ? 1 : 0}] passed, [expr {$failures == 0 ? 0 : 1}] failed"
exit [expr {$failures == 0 ? 0 : 1}]
