// Checker bind for aly_lin

bind aly_lin aly_lin_checker #(
    .NUM_LAYERS(NUM_LAYERS),
    .MC_W      (MC_W),
    .GC_W      (GC_W)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .gate_open       (gate_open),
    .busy            (busy),
    .mmse_lin_valid  (mmse_lin_valid),
    .mmse_lin_ready  (mmse_lin_ready),
    .mmse_lin_item   (mmse_lin_item),
    .lin_disp_valid  (lin_disp_valid),
    .lin_disp_marker (lin_disp_item.hdr.marker),
    .lin_disp_seed_re(lin_disp_item.seed_re),
    .lin_disp_seed_im(lin_disp_item.seed_im),
    .lin_disp_llr    (lin_disp_item.llr),
    .push            (tag_q[STAGES-1].valid),
    .out_ready       (out_ready),
    .accept          (accept),
    .accept_split    (in_split),
    .cfg_all_job     (cfg_all_job),
    .stage0_valid    (tag_q[0].valid),
    .stage0_ctx      (tag_q[0].hdr.ctx),
    .x_s0_q          (x_s0_q),
    .bias_s0_q       (bias_s0_q),
    .gain_s0_q       (gain_s0_q),
    .x_s1_q          (x_s1_q),
    .mc_s1_q         (mc_s1_q),
    .gc_s1_q         (gc_s1_q)
);
