# Qufu-BTM timing constraints (ASAP7, times in ps)

set clock_period 3125.0
set clock_port clk_i
set setup_uncertainty 60.0
set hold_uncertainty 20.0

# Set the allowances of the top level
# A unit is laid out alone, so the top level must keep the clocks of any two units within
# tree_skew of each other at their clk_i ports, a route between two unit ports within top_wire,
# and the tree from the reset synchronizer to every unit's rst_ni within reset_wire.
set tree_skew 30.0
set top_wire 150.0
set reset_wire 500.0

# Set what a unit may assume at its inputs
set unit_input_max 1250.0
set unit_input_min 50.0
set unit_reset_max 1000.0
set unit_reset_min 50.0
set ready_input_max 750.0

# Derive what a unit must guarantee at its outputs
# An output must settle early enough that the slowest route and the clock skew still meet the
# receiver's maximum input delay, and must hold long enough that the receiver's minimum input delay
# is met after the skew. The uncertainty of the driver's own check is counted on top.
set unit_output_max [expr {$clock_period - $setup_uncertainty + $top_wire + $tree_skew - $unit_input_max}]
set unit_output_min [expr {$hold_uncertainty - $unit_input_min - $tree_skew}]
set reset_output_max [expr {$clock_period - $setup_uncertainty + $reset_wire + $tree_skew - $unit_reset_max}]
set reset_output_min [expr {$hold_uncertainty - $unit_reset_min - $tree_skew}]
set ready_output_max [expr {$clock_period - $setup_uncertainty + $top_wire + $tree_skew - $ready_input_max}]

# Name the design, and whether its rst_ni is the board reset
# qf_top and the glue hold the reset synchronizer, so their rst_ni is the board reset. Every other
# unit takes the synchronized reset.
set design_name qf_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design_name $::env(DESIGN_NAME)
}
set chip_top [expr {$design_name eq "qf_top"}]
set board_reset [expr {$design_name in {qf_top qf_glue}}]

# Add the top-level route to the block ports inside a unit
set port_wire [expr {$chip_top ? 0.0 : $top_wire}]

# Create the clock
create_clock -name clk_i -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_i]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_i]

# Collect the ports of one group
proc port_group {names} {
  set ports {}
  foreach name $names {
    foreach port [get_ports -quiet $name] {
      lappend ports $port
    }
  }
  return $ports
}

# Apply the budget of one group
proc input_budget {ports max min} {
  if {[llength $ports] == 0} {
    return
  }
  set_input_delay -clock clk_i -max $max $ports
  set_input_delay -clock clk_i -min $min $ports
}

proc output_budget {ports max min} {
  if {[llength $ports] == 0} {
    return
  }
  set_output_delay -clock clk_i -max $max $ports
  set_output_delay -clock clk_i -min $min $ports
}

# Drive and load the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4.0 [all_outputs]

# Set the budget between units
set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne $clock_port} {
    lappend unit_inputs $port
  }
}
input_budget $unit_inputs $unit_input_max $unit_input_min
output_budget [all_outputs] $unit_output_max $unit_output_min
output_budget [port_group {rst_no}] $reset_output_max $reset_output_min

# Set the budget of the record handshake
# The voter reads its next bank word in the cycle in which the host takes a word, so the host's
# ready passes through the voter to the framer. The ready gets an earlier budget at both ends.
input_budget [port_group {rec_ready_i}] $ready_input_max $unit_input_min
output_budget [port_group {vote_rec_ready_o pass_rec_ready_o}] $ready_output_max $unit_output_min

# Set the APB4 budget
input_budget [port_group {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}] \
  [expr {1250.0 + $port_wire}] 100.0

# Set the AXI4-Stream budget
input_budget [port_group {tready_i}] [expr {1250.0 + $port_wire}] 100.0

# Set the ADC budget
# The converter interface registers strobe and data on clk_i next to the block, so only a fifth of the period is taken outside.
input_budget [port_group {adc_strobe_i adc_data_i*}] [expr {625.0 + $port_wire}] 100.0

# Set the budgets of the block outputs
# Inside a unit the budget between units is the tighter one and stays.
if {$chip_top} {
  output_budget [port_group {pready_o prdata_o* pslverr_o}] 1250.0 25.0
  output_budget [port_group {tvalid_o tdata_o* tlast_o}] 1250.0 25.0
  output_budget [port_group {dac_en_o dac_unit_o*}] 1000.0 25.0
  output_budget [port_group {irq_o safe_state_o}] 1250.0 25.0
}

# Cut the asynchronous inputs
# pps_i and odo_pulse_i enter through two-flop synchronizers, so no clock relation holds at the pin.
set async_inputs [port_group {pps_i odo_pulse_i}]
input_budget $async_inputs 1250.0 100.0
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# The board reset only clears the reset synchronizer, whose release is synchronous.
# The synchronized reset of a unit stays timed, for recovery and removal at its flops.
set reset_input [port_group {rst_ni}]
if {$board_reset} {
  input_budget $reset_input 1250.0 100.0
  set_false_path -from $reset_input
} else {
  input_budget $reset_input $unit_reset_max $unit_reset_min
}

# Time data pins only before placement
# The reset nets are not buffered until placement, so synthesis cuts every path into an asynchronous pin.
if {[info exists ::env(SDC_DATA_PINS_ONLY)] && $::env(SDC_DATA_PINS_ONLY)} {
  set_false_path -to [all_registers -async_pins]
}
