`verilator_config
// The bypass FIFO is deeper than the pipeline, so its ready is never low, as the checker asserts.
lint_off -rule UNUSEDSIGNAL -file "*aly_llr.sv" -match "*bypass_ready*"
// Every bypass pop has a FIFO entry behind it, as the checker asserts.
lint_off -rule UNUSEDSIGNAL -file "*aly_llr.sv" -match "*bypass_valid*"
