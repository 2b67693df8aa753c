`verilator_config
// The load-driven engine policy that reads the context state and the load
// thresholds is not built yet, so these aly_cfg outputs have no reader.
lint_off -rule UNUSEDSIGNAL -file "*aly_top.sv" -match "*cfg_all_ctx_busy*"
lint_off -rule UNUSEDSIGNAL -file "*aly_top.sv" -match "*cfg_pm_thresh_*"
// A build without DFT-spread has no aly_idft or aly_white to clock, and the
// DFT-spread outputs of aly_mmse stay idle with no reader.
lint_off -rule UNUSEDSIGNAL -file "*aly_top.sv" -match "*unit_clk*"
lint_off -rule UNUSEDSIGNAL -file "*aly_top.sv" -match "*unit_gate_open*"
lint_off -rule UNUSEDSIGNAL -file "*aly_top.sv" -match "*mmse_idft_*"
lint_off -rule UNUSEDSIGNAL -file "*aly_top.sv" -match "*mmse_white_*"
// The small build has one engine, so the second engine enable has no reader.
lint_off -rule UNUSEDSIGNAL -file "*aly_top.sv" -match "*pm_array_engine_enable*"
// Only the chan follower can hold the leader back from a switch, so the idle
// output of the lin follower is not read.
lint_off -rule UNUSEDSIGNAL -file "*aly_top.sv" -match "*lin_follow_idle*"
