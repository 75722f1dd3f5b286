# Stanger-TTCC timing constraints

set clk_period 12.5
set input_max [expr {$clk_period * 0.3}]
set input_min 0.5
set output_max [expr {$clk_period * 0.3}]
set output_min 0.5

# Clocks
create_clock -name clk -period $clk_period [get_ports clk_i]
create_clock -name bg_clk -period $clk_period [get_ports bg_clk_i]

# Leave margin for oscillator jitter and the clock tree not yet built
set_clock_uncertainty -setup 0.25 [all_clocks]

# The two oscillators are asynchronous to each other. Every signal that crosses goes through a
# synchronizer or handshake wrapper, so no path between the domains is timed.
set_clock_groups -asynchronous -group {clk} -group {bg_clk}

# Group the ports by domain
# The same file constrains the whole controller and the guardian laid out alone, whose
# engine side ports (register bus, cycle start, transmit enables, events) belong to clk_i.
proc stg_ports {direction patterns} {
  set found {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet -filter "direction == $direction" $pattern] {
      lappend found $port
    }
  }
  return $found
}
set clk_inputs [stg_ports input {rst_n_i s_axi_* rxd_i* rbus_req_i* cycle_start_i txen_n_i*}]
set clk_outputs [stg_ports output {s_axi_* irq_o* txd_o* txen_n_o* rbus_rsp_o* evt_o*}]
set bg_clk_inputs [stg_ports input {bg_rst_n_i}]
set bg_clk_outputs [stg_ports output {bgen_n_o*}]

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
set_input_delay -max $input_max -clock bg_clk $bg_clk_inputs
set_input_delay -min $input_min -clock bg_clk $bg_clk_inputs
set_output_delay -max $output_max -clock bg_clk $bg_clk_outputs
set_output_delay -min $output_min -clock bg_clk $bg_clk_outputs

# Reset inputs are asserted asynchronously and released through the reset synchronizer
# wrappers, so their paths from the pins are not timed.
set_false_path -from [get_ports {rst_n_i bg_rst_n_i}]
