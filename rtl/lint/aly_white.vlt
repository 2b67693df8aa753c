`verilator_config
// aly_white is not yet instantiated in either build, so the build lint sees
// its package parameters unused. The lint-white target checks the unit with
// its package in use.
lint_off -rule UNUSEDPARAM -file "*aly_white_pkg.sv"
