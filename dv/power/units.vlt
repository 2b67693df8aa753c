`verilator_config

// Trace only the signals at the top of each unit, whose ports drive the
// netlist simulation of the power report. Deeper scopes would make the VCD
// many times larger.
tracing_off -scope "*"
tracing_on -scope "aly_top_small.u_top.u_pm" -levels 1
tracing_on -scope "aly_top_small.u_top.u_cfg" -levels 1
tracing_on -scope "aly_top_small.u_top.u_rd" -levels 1
tracing_on -scope "aly_top_small.u_top.u_qr" -levels 1
tracing_on -scope "aly_top_small.u_top.u_mmse" -levels 1
tracing_on -scope "aly_top_small.u_top.u_lin" -levels 1
tracing_on -scope "aly_top_small.u_top.u_kb_array" -levels 1
tracing_on -scope "aly_top_small.u_top.u_kb_array.u_dispatch" -levels 1
tracing_on -scope "aly_top_small.u_top.u_kb_array.g_engine*.u_kb" -levels 1
tracing_on -scope "aly_top_small.u_top.u_kb_array.u_collect" -levels 1
tracing_on -scope "aly_top_small.u_top.u_llr" -levels 1
tracing_on -scope "aly_top_small.u_top.u_wr" -levels 1
