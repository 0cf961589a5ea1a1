`verilator_config

// Concurrent assertions sample the reset through disable iff, which is not a second reset path
lint_off -rule SYNCASYNCNET

// Geometry helpers take the whole build descriptor and read only some of its fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/dnd_pkg.sv"

// The small build descriptor is used by the formal harness and the small lint build only
lint_off -rule UNUSEDPARAM -file "*rtl/dnd_pkg.sv" -match "*BUILD_SMALL*"
