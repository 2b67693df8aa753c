// Checker binds for the QR unit

bind aly_qr aly_qr_checker #(
    .NUM_LAYERS  (NUM_LAYERS),
    .NUM_ANTENNAS(NUM_ANTENNAS),
    .RESULT_DEPTH(RESULT_DEPTH)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .gate_open       (gate_open),
    .busy            (busy),
    .cfg_all_job     (cfg_all_job),
    .rd_qr_chan_valid(rd_qr_chan_valid),
    .rd_qr_chan_ready(rd_qr_chan_ready),
    .rd_qr_chan_item (rd_qr_chan_item),
    .rd_qr_re_valid  (rd_qr_re_valid),
    .rd_qr_re_ready  (rd_qr_re_ready),
    .rd_qr_re_item   (rd_qr_re_item),
    .qr_disp_valid   (qr_disp_valid),
    .qr_disp_ready   (qr_disp_ready),
    .qr_disp_item    (qr_disp_item),
    .head_valid      (head_valid),
    .head_ctx        (head.triangle.hdr.ctx),
    .head_marker     (head.triangle.hdr.marker),
    .head_release    (head_release),
    .head_discard    (u_rotate.discard),
    .head_closing    (u_rotate.release_pending_q),
    .re_drop         (u_rotate.drop),
    .step_valid      (step_valid),
    .step_first      (step_first),
    .step_last       (step_last),
    .result_count    (u_result.count_q)
);

bind aly_qr_step aly_qr_step_checker #(
    .STEP     (STEP),
    .WORKING  (WORKING),
    .PAIRS    (PAIRS),
    .GRAM_ROWS(GRAM_ROWS),
    .QUEUE_W  (QUEUE_W)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_first    (in_first),
    .in_meta     (in_meta),
    .gram_valid  (gram_valid),
    .gram_first  (gram_first),
    .queue_count (queue_count_q),
    .g1_valid_q  (g1_valid_q),
    .g1_last_q   (g1_last_q),
    .g2_done_q   (g2_done_q),
    .norm_prod_g1(norm_prod_g1),
    .cross_re_g1 (cross_re_g1),
    .cross_im_g1 (cross_im_g1),
    .norm_acc_g2 (norm_acc_g2),
    .cross_re_g2 (cross_re_g2),
    .cross_im_g2 (cross_im_g2),
    .norm_s1     (norm_s1),
    .gram_s1     (gram_s1)
);

bind aly_qr_rotate aly_qr_rotate_checker #(
    .NUM_LAYERS(NUM_LAYERS),
    .HALF      (HALF),
    .CPROD_W   (CPROD_W),
    .ROT_ACC_W (ROT_ACC_W),
    .OUT_DEPTH (OUT_DEPTH)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_all_job(cfg_all_job),
    .a_valid_q  (a_valid_q),
    .a_rotate_q (a_rotate_q),
    .a_ctx      (tag_a.hdr.ctx),
    .b_valid_q  (b_valid_q),
    .b_rotate   (rotate_b),
    .b_ctx      (b_last_q ? tag_b.hdr.ctx : tag_a.hdr.ctx),
    .prod_re_b  (prod_re_b),
    .prod_im_b  (prod_im_b),
    .acc_re_c   (acc_re_c),
    .acc_im_c   (acc_im_c),
    .reserved   (reserved_q),
    .tri_count  (u_tri_fifo.count_q),
    .head_count (u_head_fifo.count_q)
);
