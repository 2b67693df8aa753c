`verilator_config
// A build without the second engine or the DFT-spread path leaves the wake and
// busy inputs of those units unconnected inside the power manager
lint_off -rule UNUSEDSIGNAL -file "*aly_pm*.sv" -match "*unit_wake*"
lint_off -rule UNUSEDSIGNAL -file "*aly_pm*.sv" -match "*unit_busy*"
