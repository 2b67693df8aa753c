// Checker bind for the LLR unit

bind aly_llr aly_llr_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .gate_open      (gate_open),
    .array_llr_valid(array_llr_valid),
    .array_llr_ready(array_llr_ready),
    .array_llr_item (array_llr_item),
    .llr_wr_valid   (llr_wr_valid),
    .llr_wr_ready   (llr_wr_ready),
    .llr_wr_item    (llr_wr_item),
    .bypass_push    (bypass_push),
    .bypass_ready   (bypass_ready),
    .bypass_pop     (bypass_pop),
    .bypass_valid   (bypass_valid)
);
