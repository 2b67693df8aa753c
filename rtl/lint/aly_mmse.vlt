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
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*mode_ready*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*mode_valid*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*tag_ready*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*tag_valid*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*ginv_ready*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*ginv_valid*"
// Only the detector, layer and granularity fields of a job are read here.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*chan_job*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*re_job*"
// The context of a channel marker in the result FIFO is checked by the
// bound checker against the RE marker that pops it.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*result_head*"
// Without DFTS_EN the ginv stream is tied off and its ready has no reader.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*mmse_white_ready*"
// The diagonal and layer count of a finished group feed the group inverse,
// and the ginv FIFO controls the bound checker, so without DFTS_EN these
// have no reader in the design.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*finish_diag*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*finish_layers*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*tag_push*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*ginv_done*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse.sv" -match "*ginv_pop*"
// A step scales only the pivot row and the inverse column of the state.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse_step_scale.sv" -match "*state_in*"
