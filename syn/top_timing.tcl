# Timing of the assembled units

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "top_timing.tcl: $name is not set"
  }
  return $::env($name)
}

set passed 0
set failed 0
proc verdict {ok text} {
  if {$ok} {
    puts "pnr-top: ok    $text"
    incr ::passed
  } else {
    puts "pnr-top: FAIL  $text"
    incr ::failed
  }
}

proc file_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Name the unit instance that holds a pin, or none for a port of the top
proc unit_of {name} {
  set name [string map {\\ ""} $name]
  set slash [string first / $name]
  if {$slash < 0} {
    return ""
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

set results [setting PNR_TOP_RESULTS]
set reports [setting PNR_TOP_REPORTS]
file mkdir $reports
puts "pnr-top: unit results from $results"
puts "pnr-top: assumed: the top-level nets carry no parasitics, and the clock reaches every unit's clk_i at the same time"

# Read the libraries of both corners
define_corners WC BC
foreach corner {WC BC} {
  foreach lib [setting PNR_TOP_${corner}_LIBS] {
    read_liberty -corner $corner $lib
  }
}

# Read the routed netlist of every unit
set linked {}
set missing {}
foreach module [setting PNR_TOP_UNITS] {
  set netlist $results/$module/base/6_final.v
  if {[file readable $netlist]} {
    read_verilog $netlist
    lappend linked $module
  } else {
    lappend missing $module
  }
}
verdict [expr {[llength $missing] == 0}] \
  "[llength $linked] of [llength [setting PNR_TOP_UNITS]] routed unit netlists read[expr {[llength $missing] ? ", missing: [join $missing {, }]" : ""}]"

# Link the top through its own wiring
# A unit without a routed netlist becomes an empty box, so the rest can still be timed.
read_verilog [setting PNR_TOP_NETLIST]
link_design qf_top
set instances [get_cells *]
puts "pnr-top: [llength $instances] unit instances in qf_top"

# Read the ports that qf_top gives each unit
set box_ports [dict create]
set module ""
foreach line [split [file_text [setting PNR_TOP_BOXES]] "\n"] {
  if {[regexp {^\s*module\s+(\S+?)\s*\(} $line -> name]} {
    set module $name
    dict set box_ports $module {}
  } elseif {[regexp {^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;} $line -> direction high low port]} {
    if {$high eq ""} {
      dict lappend box_ports $module "$port $direction"
    } else {
      for {set bit [expr {min($high, $low)}]} {$bit <= max($high, $low)} {incr bit} {
        dict lappend box_ports $module "$port\[$bit\] $direction"
      }
    }
  }
}

# Compare them with the ports of the routed modules, bit by bit
set port_errors 0
set compared 0
foreach instance $instances {
  set module [get_property $instance ref_name]
  if {$module ni $linked} {
    continue
  }
  if {![dict exists $box_ports $module]} {
    puts "pnr-top: $module is no unit of qf_top"
    incr port_errors
    continue
  }
  set name [get_full_name $instance]
  set routed {}
  foreach pin [get_pins -of_objects $instance] {
    set port [string range [string map {\\ ""} [get_full_name $pin]] [string length $name]+1 end]
    lappend routed "$port [get_property $pin direction]"
  }
  set expected [lsort [dict get $box_ports $module]]
  set routed [lsort $routed]
  if {$expected ne $routed} {
    set extra [lmap port $routed {expr {$port in $expected ? [continue] : $port}}]
    set lacking [lmap port $expected {expr {$port in $routed ? [continue] : $port}}]
    puts "pnr-top: $name ($module) port bits only in the routed netlist: [lrange $extra 0 5], only in qf_top: [lrange $lacking 0 5]"
    incr port_errors
  }
  incr compared
}
verdict [expr {$port_errors == 0 && $compared == [llength $instances]}] \
  "ports of $compared of [llength $instances] unit instances match their routed modules in name, width and direction"

# Read each instance's parasitics at both corners
set annotated 0
foreach instance $instances {
  set module [get_property $instance ref_name]
  set spef $results/$module/base/6_final.spef
  if {$module in $linked && [file readable $spef]} {
    foreach corner {WC BC} {
      read_spef -corner $corner -path [get_full_name $instance] $spef
    }
    incr annotated
  } else {
    puts "pnr-top: no parasitics for [get_full_name $instance] ($spef)"
  }
}
verdict [expr {$annotated == [llength $instances]}] \
  "parasitics of $annotated of [llength $instances] unit instances read at WC and BC"

# Apply the chip budgets
set ::env(DESIGN_NAME) qf_top
read_sdc [setting PNR_TOP_SDC]
set_propagated_clock [all_clocks]
foreach name {setup_uncertainty hold_uncertainty tree_skew top_wire reset_wire} {
  if {![info exists ::$name]} {
    error "top_timing.tcl: the constraints set no $name"
  }
}

# Check that every unit net carries parasitics
# A net between two units has parasitics inside each unit only, so its driver's network lacks the
# far loads and is listed as partial. That is expected for such nets and fails any other.
set annotation_report $reports/annotation.rpt
report_parasitic_annotation -report_unannotated > $annotation_report
set sections 0
set section ""
set unit_nets 0
set border_nets 0
set top_nets 0
set unparsed 0
foreach line [split [file_text $annotation_report] "\n"] {
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[regexp {^Found [0-9]+ (partially )?unannotated drivers\.$} $line -> partial]} {
    incr sections
    set section [expr {$partial eq "" ? "none" : "partial"}]
    continue
  }
  set driver [get_pins -quiet $line]
  if {[llength $driver] == 0} {
    if {[llength [get_ports -quiet $line]] > 0} {
      incr top_nets
    } else {
      puts "pnr-top: unparsed line in $annotation_report: $line"
      incr unparsed
    }
    continue
  }
  set unit [unit_of $line]
  set loads {}
  foreach pin [get_fanout -from $driver -pin_levels 1] {
    if {[get_property $pin direction] ne "output"} {
      lappend loads [get_full_name $pin]
    }
  }
  if {[llength $loads] == 0} {
    continue
  }
  set outside [llength [lmap load $loads {expr {[unit_of $load] eq $unit ? [continue] : $load}}]]
  if {$section eq "partial" && $outside > 0} {
    incr border_nets
  } elseif {[incr unit_nets] <= 5} {
    puts "pnr-top: no parasitics on the unit net of $line ($section)"
  }
}
verdict [expr {$sections == 2 && $unparsed == 0 && $unit_nets == 0}] \
  "$unit_nets unit nets without parasitics ($border_nets nets between units and $top_nets top ports listed as partial or none, $unparsed lines unparsed)"

# Collect the unit pins that border paths pass
set border_pins {}
set unit_pins [dict create]
foreach instance $instances {
  set inputs {}
  set outputs {}
  foreach pin [get_pins -of_objects $instance] {
    if {[get_property $pin is_clock]} {
      continue
    }
    lappend border_pins $pin
    if {[get_property $pin direction] eq "input"} {
      lappend inputs $pin
    } else {
      lappend outputs $pin
    }
  }
  dict set unit_pins [get_full_name $instance] [list $inputs $outputs]
}
puts "pnr-top: [llength $border_pins] unit pins bound the border paths"

# Sort the register pins into data and reset
set reset_pins [dict create]
foreach pin [all_registers -async_pins] {
  dict set reset_pins [get_full_name $pin] 1
}

# Count the top-level nets that a path crosses
# The points alternate between a driver and a load, and a wire that leaves its own net has passed
# a unit port.
proc crossings {end} {
  set count 0
  set driver ""
  foreach point [get_property $end points] {
    set net [get_full_name [get_property [get_property $point pin] net]]
    if {$driver eq ""} {
      set driver $net
    } else {
      if {$net ne $driver} {
        incr count
      }
      set driver ""
    }
  }
  return $count
}

# Keep what is reported of a path, because path objects do not outlive the next search
# The skew of a path end counts the uncertainty too, so that is taken off again for the launch clock.
proc path_entry {end slack nets delay} {
  set capture [expr {[$end target_clk_delay] * 1e12}]
  set skew [expr {[$end clk_skew] * 1e12}]
  set launch [expr {$delay eq "max" ? $capture + $skew - $::uncertainty(max) : $capture + $skew + $::uncertainty(min)}]
  return [list $slack [get_full_name [get_property $end startpoint]] $nets $launch $capture]
}

# Gather the worst border path to each endpoint
# Each path is charged once with the top-level route in the uncertainty. A path that runs through
# a unit from port to port crosses more top-level nets, so it is charged once more for each.
# Such paths are searched unit by unit, because a wire that leaves one unit and enters the next
# passes an input and an output port at once.
proc border_ends {corner delay kind} {
  global border_pins unit_pins reset_pins top_wire through_count
  set worst [dict create]
  set through_count 0
  set ends [find_timing_paths -through $border_pins -path_delay $delay -corner $corner \
    -group_path_count 10000000 -endpoint_path_count 1]
  foreach end $ends {
    set endpoint [get_full_name [get_property $end endpoint]]
    if {[dict exists $reset_pins $endpoint] != ($kind eq "reset")} {
      continue
    }
    dict set worst $endpoint [path_entry $end [get_property $end slack] 1 $delay]
  }
  if {$delay ne "max"} {
    return $worst
  }
  dict for {unit pins} $unit_pins {
    lassign $pins inputs outputs
    if {[llength $inputs] == 0 || [llength $outputs] == 0} {
      continue
    }
    set through [find_timing_paths -through $inputs -through $outputs -path_delay $delay \
      -corner $corner -group_path_count 10000000 -endpoint_path_count 1]
    foreach end $through {
      set endpoint [get_full_name [get_property $end endpoint]]
      if {[dict exists $reset_pins $endpoint] != ($kind eq "reset")} {
        continue
      }
      set count [crossings $end]
      if {$count < 2} {
        continue
      }
      incr through_count
      set slack [expr {[get_property $end slack] - ($count - 1) * $top_wire}]
      if {![dict exists $worst $endpoint] || $slack < [lindex [dict get $worst $endpoint] 0]} {
        dict set worst $endpoint [path_entry $end $slack $count $delay]
      }
    }
  }
  return $worst
}

# Describe a kept path
proc describe {endpoint entry} {
  lassign $entry slack start nets launch capture
  return [format "%s to %s, %d top-level nets, launch clock %.1f ps, capture clock %.1f ps" \
    $start $endpoint $nets $launch $capture]
}

# Time one check at one corner and judge it
proc judge {label corner delay kind} {
  global reports through_count
  set worst [border_ends $corner $delay $kind]
  set count [dict size $worst]
  if {$count == 0} {
    verdict 0 "$label at $corner: no border path timed"
    return {}
  }
  set sorted [lsort -real -index 1 [lmap {endpoint entry} $worst {list $endpoint [lindex $entry 0]}]]
  lassign [lindex $sorted 0] endpoint slack
  set start [lindex [dict get $worst $endpoint] 1]
  verdict [expr {$slack >= 0}] [format "%s at %s: worst slack %.1f ps over %d border paths (%d through a unit), at %s from %s" \
    $label $corner $slack $count $through_count $endpoint $start]
  set file $reports/[string tolower "${label}_$corner"].rpt
  set channel [open $file w]
  foreach item $sorted {
    lassign $item endpoint slack
    puts $channel [format "%10.1f  %s" $slack [describe $endpoint [dict get $worst $endpoint]]]
  }
  close $channel
  foreach item $sorted {
    lassign $item endpoint slack
    if {$slack >= 0} {
      break
    }
    puts [format "pnr-top: %s at %s misses by %.1f ps: %s" $label $corner [expr {-$slack}] \
      [describe $endpoint [dict get $worst $endpoint]]]
  }
  report_checks -to [get_pins [lindex $sorted 0 0]] -through $::border_pins -path_delay $delay -corner $corner \
    -format full_clock_expanded -fields {capacitance slew fanout} -digits 1 \
    > $reports/[string tolower "${label}_$corner"]_worst.rpt
  return $worst
}

# Time data paths with the route and the skew between units as uncertainty
set uncertainty(max) [expr {$setup_uncertainty + $tree_skew + $top_wire}]
set uncertainty(min) [expr {$hold_uncertainty + $tree_skew}]
set_clock_uncertainty -setup $uncertainty(max) [get_clocks clk_i]
set_clock_uncertainty -hold $uncertainty(min) [get_clocks clk_i]
puts "pnr-top: data paths: setup uncertainty $uncertainty(max) ps (with tree_skew and top_wire), hold uncertainty $uncertainty(min) ps (with tree_skew)"
foreach corner {WC BC} {
  judge setup $corner max data
  judge hold $corner min data
}

# Time the synchronized reset with the reset tree as uncertainty
set uncertainty(max) [expr {$setup_uncertainty + $tree_skew + $reset_wire}]
set_clock_uncertainty -setup $uncertainty(max) [get_clocks clk_i]
puts "pnr-top: reset paths: recovery uncertainty $uncertainty(max) ps (with tree_skew and reset_wire), removal uncertainty $uncertainty(min) ps (with tree_skew)"
foreach corner {WC BC} {
  set recovery [judge recovery $corner max reset]
  judge removal $corner min reset

  # Check that the reset reaches every flop of every unit but the glue
  # A set or clear pin held by a tie cell is no reset pin.
  set untimed {}
  set reset_count 0
  foreach pin [all_registers -async_pins] {
    set name [get_full_name $pin]
    set unit [unit_of $name]
    if {$unit eq "u_glue"} {
      continue
    }
    set drivers [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction==output"]
    if {[llength $drivers] == 1 && [string match TIE* [get_property [get_property [lindex $drivers 0] instance] ref_name]]} {
      continue
    }
    incr reset_count
    if {![dict exists $recovery $name]
        || [unit_of [lindex [dict get $recovery $name] 1]] ne "u_glue"} {
      lappend untimed $name
    }
  }
  verdict [expr {$reset_count > 0 && [llength $untimed] == 0}] \
    "reset at $corner: [expr {$reset_count - [llength $untimed]}] of $reset_count reset pins outside the glue reached from the synchronizer[expr {[llength $untimed] ? ", first untimed: [lindex $untimed 0]" : ""}]"
}

puts "pnr-top: $passed passed, $failed failed"
exit [expr {$failed == 0 ? 0 : 1}]
