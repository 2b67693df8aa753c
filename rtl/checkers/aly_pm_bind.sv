// Checker binds for the power manager

bind aly_pm aly_pm_checker #(
    .NUM_ENGINES(NUM_ENGINES),
    .DFTS_EN    (DFTS_EN)
) u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg_pm_engine_mode    (cfg_pm_engine_mode),
    .cfg_pm_gate_en        (cfg_pm_gate_en),
    .load_high             (load_high),
    .unit_wake             (unit_wake),
    .unit_busy             (unit_busy),
    .unit_gate_open        (unit_gate_open),
    .unit_fed              (unit_fed),
    .unit_quiesce          (unit_quiesce),
    .unit_open_request     (unit_open_request),
    .unit_close_request    (unit_close_request),
    .group_active          (group_active),
    .pm_array_engine_enable(pm_array_engine_enable),
    .pm_all_dfts_enable    (pm_all_dfts_enable),
    .pm_cfg_engines_active (pm_cfg_engines_active),
    .pm_cfg_quiesce        (pm_cfg_quiesce)
);

bind aly_pm_load aly_pm_load_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctx_rise         (ctx_rise),
    .ctx_fall         (ctx_fall),
    .start_valid_s1   (start_valid_s1),
    .start_valid_s2   (start_valid_s2),
    .start_valid_s3   (start_valid_s3),
    .disp_valid_s1    (disp_valid_s1),
    .disp_ctx_s1      (disp_ctx_s1),
    .disp_work_s1     (disp_work_s1),
    .ctx_work_q       (ctx_work_q),
    .added_q          (added_q),
    .removed_q        (removed_q),
    .removed_pending_q(removed_pending_q)
);
