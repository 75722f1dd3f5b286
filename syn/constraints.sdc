# Stanger-TTCC timing constraints

set clk_period 12.5
set input_max [expr {$clk_period * 0.3}]
set input_min 0.5
set output_max [expr {$clk_period * 0.3}]
set output_min 0.5

# Clocks
# A block laid out alone may have only one of the two clock ports.
set clock_ports {}
if {[llength [get_ports -quiet clk_i]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk_i]
  lappend clock_ports clk_i
}
if {[llength [get_ports -quiet bg_clk_i]] > 0} {
  create_clock -name bg_clk -period $clk_period [get_ports bg_clk_i]
  lappend clock_ports bg_clk_i
}

# Leave margin for oscillator jitter and the clock tree not yet built
set_clock_uncertainty -setup 0.25 [all_clocks]

# Bound the paths between the two oscillators
# Every crossing goes through a synchronizer or handshake wrapper. A handshake holds its data
# from the request to the acknowledge, and the destination takes it two to three of its periods
# after the request, so each data bit and each synchronizer or pulse input must arrive within one
# destination period, without clock latency. Hold is not checked across the domains.
if {[llength $clock_ports] == 2} {
  foreach {from to} {clk bg_clk bg_clk clk} {
    set_max_delay -ignore_clock_latency $clk_period -from [get_clocks $from] -to [get_clocks $to]
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
  }
}

# Group the ports by domain
# Only the guardian reset and enables belong to bg_clk_i. Every other port, also those of a
# unit laid out alone (the guardian's register bus, cycle start and transmit enables), belongs
# to clk_i.
proc stg_ports {direction keep} {
  set found {}
  foreach port [get_ports -quiet -filter "direction == $direction" *] {
    set name [get_full_name $port]
    set in_bg [expr {[string match bg_rst_n_i $name] || [string match bgen_n_o* $name]}]
    if {$name in $::clock_ports || $in_bg != $keep} {
      continue
    }
    lappend found $port
  }
  return $found
}
set clk_inputs [stg_ports input 0]
set clk_outputs [stg_ports output 0]
set bg_clk_inputs [stg_ports input 1]
set bg_clk_outputs [stg_ports output 1]

# Port drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [concat $clk_inputs $bg_clk_inputs]
set_load 0.01 [concat $clk_outputs $bg_clk_outputs]

# Engine domain ports
# The line inputs rxd_i are asynchronous and enter through synchronizers, so their delays
# only bound the wire to the first synchronizer stage.
set_input_delay -max $input_max -clock clk $clk_inputs
set_input_delay -min $input_min -clock clk $clk_inputs
set_output_delay -max $output_max -clock clk $clk_outputs
set_output_delay -min $output_min -clock clk $clk_outputs

# Guardian domain ports
if {[llength $bg_clk_inputs] > 0} {
  set_input_delay -max $input_max -clock bg_clk $bg_clk_inputs
  set_input_delay -min $input_min -clock bg_clk $bg_clk_inputs
}
if {[llength $bg_clk_outputs] > 0} {
  set_output_delay -max $output_max -clock bg_clk $bg_clk_outputs
  set_output_delay -min $output_min -clock bg_clk $bg_clk_outputs
}

# Leave the raw reset pins untimed
# The controller's rst_n_i and bg_rst_n_i and the guardian's bg_rst_n_i enter only reset
# synchronizer wrappers. Every other block receives on rst_n_i the synchronized clk_i reset,
# released on clk_i, so it is timed as a clk_i input, with recovery and removal at every flop.
set raw_resets {bg_rst_n_i}
if {$::env(DESIGN_NAME) eq "stg_ttcc"} {
  lappend raw_resets rst_n_i
}
set_false_path -from [get_ports -quiet $raw_resets]
