`verilator_config

// The synchronized reset is reported as data_rsp_o, whose tready is the reset itself, and every
// synchronous sample of it is a concurrent assertion. Only the first such sample of a net is reported,
// so this also passes any later synchronous use of the synchronized reset.
lint_off -rule SYNCASYNCNET -file "*rtl/dnd_top.sv" -match "*'data_rsp_o'*"

// Geometry helpers take the whole build descriptor and read only some of its fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/dnd_pkg.sv"

// The small build descriptor is used by the formal harness and the small lint build only
lint_off -rule UNUSEDPARAM -file "*rtl/dnd_pkg.sv" -match "*BUILD_SMALL*"
