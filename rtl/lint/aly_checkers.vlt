`verilator_config
// The step checker reads only the marker and layer count of the meta, and the
// last step has no column pairs, so some of its copies are unread there.
lint_off -rule UNUSEDSIGNAL -file "*aly_qr_step_checker.sv"
// The Gram checker sees whole column and product arrays but checks only the
// lanes of antennas the build lacks.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse_gram_checker.sv"
// The apply checker checks the RE samples of absent antennas, which only the
// small build has.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse_apply_checker.sv" -match "*accept_data*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse_apply_checker.sv" -match "*y_s0_q*"
// Without DFTS_EN the group mode FIFO is absent and its valid is unread.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse_checker.sv" -match "*mode_valid*"
// The finish checker reads the diagonal of the layers of the build only.
lint_off -rule UNUSEDSIGNAL -file "*aly_mmse_finish_checker.sv" -match "*diag*"
// The aly_lin checker sees every layer lane and checks those of the build.
lint_off -rule UNUSEDSIGNAL -file "*aly_lin_checker.sv" -match "*_s0_q*"
lint_off -rule UNUSEDSIGNAL -file "*aly_lin_checker.sv" -match "*_s1_q*"
// Enable counters are bound to every FIFO, RAM and rsqrt, and only the
// counted units' checkers read them.
lint_off -rule UNUSEDSIGNAL -file "*aly_activity_counter.sv" -match "*flop_bits*"
lint_off -rule UNUSEDSIGNAL -file "*aly_activity_counter.sv" -match "*enable_bits_q*"
// The rotator checker reads only the layer count of each job context.
lint_off -rule UNUSEDSIGNAL -file "*aly_qr_rotate_checker.sv" -match "*cfg_all_job*"
// The tie index of a tree candidate reads only its parent rank and child bit.
lint_off -rule UNUSEDSIGNAL -file "*aly_kb_tree_order_pkg.sv" -match "*cand*"
// The merge checkers read only the context, symbol and marker of the headers
// and entries they are given.
lint_off -rule UNUSEDSIGNAL -file "*aly_mix_lead_checker.sv" -match "*in_a_hdr*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mix_lead_checker.sv" -match "*segment_q*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mix_lead_checker.sv" -match "*entry*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mix_lead_checker.sv" -match "*fired*"
lint_off -rule UNUSEDSIGNAL -file "*aly_mix_follow_checker.sv" -match "*item*"
