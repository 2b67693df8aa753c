// Checker bind for aly_lin

bind aly_lin aly_lin_checker #(
    .NUM_LAYERS(NUM_LAYERS)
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
    .accept_split    (in_split)
);
