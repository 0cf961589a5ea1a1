# Reset tree held untimed

# Cut the paths through the reset synchronizer's outputs until the clock tree step. Its output reaches
# every flop and stays one unbuffered net until placement repairs it. The cut goes into the layout's
# own constraints, because synthesis reads the same SDC and keeps timing the reset. It is written with
# -through so that it stays apart from the SDC's own false paths from the ports.
set reset_outputs [get_pins -quiet {u_reset_sync.u_sync.stage_q*/Q*} -filter "direction == output"]
if {[llength $reset_outputs] != 2} {
  error "reset synchronizer outputs not found in the netlist"
}
set_false_path -through $reset_outputs
puts "reset tree: untimed through [llength $reset_outputs] synchronizer outputs until the clock tree"
