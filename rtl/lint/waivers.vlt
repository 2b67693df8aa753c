`verilator_config
// The package holds the constants of every unit and both builds, so any one
// module or build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*aly_pkg.sv"
// Assertions name the reset in "disable iff", which Verilator counts as a
// synchronous use of an asynchronous reset; the design itself uses it only
// asynchronously.
lint_off -rule SYNCASYNCNET
