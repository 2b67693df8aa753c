`verilator_config
// Channel columns need only the header's marker and context fields.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*rd_mmse_chan_item*"
// FIFO readies and counts are read only by the bound checker, which proves
// that the reservations keep every push within the depth.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*columns_ready*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*columns_valid*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*columns_count*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*result_ready*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*result_count*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*out_ready*"
// Only the detector, layer and granularity fields of a job are read here.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*chan_job*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*re_job*"
// The context of a channel marker in the result FIFO is checked by the
// bound checker against the RE marker that pops it.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*result_head*"
