`verilator_config

// The synchronized reset drives both tready outputs and the ingest's beat qualifier, and the write
// channel's b_ready, as data, and concurrent assertions sample it through disable iff. Lint reports the
// net under the name data_rsp_o, because that tready is the reset itself, and it names only the first
// synchronous sample of a net, so this also passes any later synchronous use of the synchronized reset.
lint_off -rule SYNCASYNCNET -file "*rtl/dnd_top.sv" -match "*'data_rsp_o'*"

// Geometry helpers take the whole build descriptor and read only some of its fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/dnd_pkg.sv"

// The small build descriptor is used by the formal harness and the small lint build only
lint_off -rule UNUSEDPARAM -file "*rtl/dnd_pkg.sv" -match "*BUILD_SMALL*"
