`verilator_config
// AXI4-Lite protection bits carry no meaning for this register space
lint_off -rule UNUSEDSIGNAL -file "*aly_cfg_port.sv" -match "*s_axil_*prot*"
// Registers are word aligned and the byte offset within a word is ignored
lint_off -rule UNUSEDSIGNAL -file "*aly_cfg_port.sv" -match "*s_axil_*addr*"
// The start queue has one entry per context, so it never refuses a push
lint_off -rule UNUSEDSIGNAL -file "*aly_cfg_jobs.sv" -match "*start_in_ready*"
lint_off -rule UNUSEDSIGNAL -file "*aly_cfg_jobs.sv" -match "*start_count*"
