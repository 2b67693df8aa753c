`verilator_config
// The transform reads the header and the equalized samples only; the bias and gain lanes serve the CP-OFDM path, and the subcarrier index is checked by the checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/idft/aly_idft.sv" -match "*'mmse_idft_item'*"
// A job context is looked up for its layer count and PRB count only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/idft/aly_idft.sv" -match "*'in_job'*"
// The order queue accepts a push only when it has a slot, so its count is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/idft/aly_idft.sv" -match "*'order_count'*"
// Fill, transform and drain each use their own fields of the shared size plan.
lint_off -rule UNUSEDSIGNAL -file "*rtl/idft/aly_idft*.sv" -match "*'plan'*"
// With aly_idft linted as its own top, the packages of the other units are read but not used.
lint_off -rule UNUSEDPARAM -file "*rtl/kb/aly_kb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/mmse/aly_mmse_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/qr/aly_qr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/wr/aly_wr_pkg.sv"
// aly_top does not instantiate aly_idft yet, so the builds read its packages without using them.
lint_off -rule UNUSEDPARAM -file "*rtl/idft/aly_idft_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/idft/aly_idft_tables_pkg.sv"
