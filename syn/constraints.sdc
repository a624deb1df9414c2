# Qufu-BTM timing constraints (ASAP7, times in ps)

set clock_period 3125.0
set clock_port clk_i

# Name the chip top, where rst_ni is the board reset
set design_name qf_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design_name $::env(DESIGN_NAME)
}
set chip_top [expr {$design_name eq "qf_top"}]

# Create the clock
create_clock -name clk_i -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 60.0 [get_clocks clk_i]
set_clock_uncertainty -hold 20.0 [get_clocks clk_i]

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

# Set the default budget between units
set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne $clock_port} {
    lappend unit_inputs $port
  }
}
input_budget $unit_inputs 1250.0 50.0
output_budget [all_outputs] 1250.0 25.0

# Set the APB4 budget
input_budget [port_group {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}] 1250.0 100.0
output_budget [port_group {pready_o prdata_o* pslverr_o}] 1250.0 25.0

# Set the AXI4-Stream budget
input_budget [port_group {tready_i}] 1250.0 100.0
output_budget [port_group {tvalid_o tdata_o* tlast_o}] 1250.0 25.0

# Set the ADC budget
# The converter interface registers strobe and data on clk_i next to the block, so only a fifth of the period is taken outside.
input_budget [port_group {adc_strobe_i adc_data_i*}] 625.0 100.0

# Set the DAC and status budget
output_budget [port_group {dac_en_o dac_unit_o*}] 1000.0 25.0
output_budget [port_group {irq_o safe_state_o}] 1250.0 25.0

# Cut the asynchronous inputs
# pps_i and odo_pulse_i enter through two-flop synchronizers, so no clock relation holds at the pin.
set async_inputs [port_group {pps_i odo_pulse_i}]
input_budget $async_inputs 1250.0 100.0
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# At the chip top rst_ni only clears the reset synchronizer, whose release is synchronous.
# Inside a unit rst_ni is the synchronized reset and stays timed.
set reset_input [port_group {rst_ni}]
if {$chip_top} {
  input_budget $reset_input 1250.0 100.0
  set_false_path -from $reset_input
} else {
  input_budget $reset_input 150.0 50.0
}

# Time data pins only before placement
# The reset nets are not buffered until placement, so synthesis cuts every path into an asynchronous pin.
if {[info exists ::env(SDC_DATA_PINS_ONLY)] && $::env(SDC_DATA_PINS_ONLY)} {
  set_false_path -to [all_registers -async_pins]
}
