// Checker bind for the power manager

bind aly_pm aly_pm_checker #(
    .NUM_ENGINES(NUM_ENGINES),
    .DFTS_EN    (DFTS_EN)
) u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg_pm_engine_mode    (cfg_pm_engine_mode),
    .cfg_pm_gate_en        (cfg_pm_gate_en),
    .unit_wake             (unit_wake),
    .unit_busy             (unit_busy),
    .unit_gate_open        (unit_gate_open),
    .pm_array_engine_enable(pm_array_engine_enable),
    .pm_cfg_engines_active (pm_cfg_engines_active),
    .pm_cfg_quiesce        (pm_cfg_quiesce)
);
