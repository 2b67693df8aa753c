`verilator_config
// The package holds the constants of every unit and both builds, so any one
// module or build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*aly_pkg.sv"
// A job takes its path by its mode and validity only, so the function reads
// two fields of the whole context it is given.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/aly_pkg.sv" -match "*'job'*"
// Assertions name the reset in "disable iff", which Verilator counts as a
// synchronous use of an asynchronous reset; the design itself uses it only
// asynchronously.
lint_off -rule SYNCASYNCNET
// The segment merges read only the context, symbol, marker and symbol_last
// of an item header.
lint_off -rule UNUSEDSIGNAL -file "*aly_mix_lead.sv" -match "*_hdr*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mix_follow.sv" -match "*_hdr*"
