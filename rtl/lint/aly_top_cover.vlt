`verilator_config
// The top-level cover points read a few fields of the job being started.
lint_off -rule UNUSEDSIGNAL -file "*aly_top_cover.sv" -match "*start_job*"
// The reset flag of the cover points starts at zero on purpose, so that the
// random state before the first reset is never counted.
lint_off -rule PROCASSINIT -file "*aly_top_cover.sv" -match "*reset_seen_q*"
