`verilator_config
// The small build reads the package but has no aly_white, so its parameters
// go unused there.
lint_off -rule UNUSEDPARAM -file "*aly_white_pkg.sv"

// The solver registers take the whole cursor but never read its valid bit.
lint_off -rule UNUSEDSIGNAL -file "*aly_white_store.sv" -match "*'cursor'*"
