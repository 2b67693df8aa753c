`verilator_config
// Only the detector, layer, modulation and scale fields of a job are read.
lint_off -rule UNUSEDSIGNAL -file "*aly_lin.sv" -match "*in_job*"
// The output FIFO ready is read only by the bound checker, which asserts
// that the credit check keeps every push within the depth.
lint_off -rule UNUSEDSIGNAL -file "*aly_lin.sv" -match "*out_ready*"
