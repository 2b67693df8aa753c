`verilator_config
// A build without the second engine or the DFT-spread path leaves the wake and
// busy inputs of those units unconnected inside the power manager
lint_off -rule UNUSEDSIGNAL -file "*aly_pm*.sv" -match "*unit_wake*"
lint_off -rule UNUSEDSIGNAL -file "*aly_pm*.sv" -match "*unit_busy*"
lint_off -rule UNUSEDSIGNAL -file "*aly_pm*.sv" -match "*unit_active*"
// The checkers take whole per-unit vectors and check only the units that have
// the property
lint_off -rule UNUSEDSIGNAL -file "*aly_pm_*checker.sv"
// The load count reads only the size, detector and pacing fields of a job
lint_off -rule UNUSEDSIGNAL -file "*aly_pm_load.sv" -match "*start_job*"
lint_off -rule UNUSEDSIGNAL -file "*aly_pm_load.sv" -match "*disp_job*"
