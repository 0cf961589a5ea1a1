# Reset release timing

# Restore the paths through the reset synchronizer now that repair has buffered its net
set reset_outputs [get_pins -quiet {u_reset_sync.u_sync.stage_q*/Q*} -filter "direction == output"]
if {[llength $reset_outputs] != 2} {
  error "reset synchronizer outputs not found in the netlist"
}
unset_path_exceptions -through $reset_outputs
puts "reset release: timed through [llength $reset_outputs] synchronizer outputs from here on"
