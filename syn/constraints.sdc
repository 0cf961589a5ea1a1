# Decoder timing constraints

# ASAP7 libraries count time in ps, so the 360 MHz period is 2778
set clock_period 2778
set clock_port_name clk_i
set async_port_names {rst_ni sync_i}

# Budget the neighbours at the ports
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 0

# Create the clock
set clock_port [get_ports $clock_port_name]
create_clock -name core_clock -period $clock_period -waveform [list 0 [expr {$clock_period / 2.0}]] $clock_port
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 10 [get_clocks core_clock]

# Sort the inputs
set sync_inputs {}
set async_inputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name eq $clock_port_name} {
    continue
  } elseif {$name in $async_port_names} {
    lappend async_inputs $port
  } else {
    lappend sync_inputs $port
  }
}

# Constrain the synchronous inputs
set_input_delay -max $input_delay_max -clock core_clock $sync_inputs
set_input_delay -min $input_delay_min -clock core_clock $sync_inputs

# Constrain the outputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

# rst_ni is asserted asynchronously and released through the reset synchronizer, and sync_i comes
# from another clock and only enters a two-flop synchronizer. Both carry port delays so that no port
# is left unconstrained, but no path from them is timed.
if {[llength $async_inputs] > 0} {
  set_input_delay -max $input_delay_max -clock core_clock $async_inputs
  set_input_delay -min $input_delay_min -clock core_clock $async_inputs
  set_false_path -from $async_inputs
}
