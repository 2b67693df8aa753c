// Checker bind for aly_mmse

bind aly_mmse aly_mmse_checker #(
    .RESULT_DEPTH  (RESULT_DEPTH),
    .GROUP_INTERVAL(aly_mmse_pkg::GROUP_INTERVAL),
    .DFTS_EN       (DFTS_EN)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .gate_open         (gate_open),
    .busy              (busy),
    .rd_mmse_chan_valid(rd_mmse_chan_valid),
    .rd_mmse_chan_ready(rd_mmse_chan_ready),
    .rd_mmse_chan_item (rd_mmse_chan_item),
    .rd_mmse_re_valid  (rd_mmse_re_valid),
    .rd_mmse_re_ready  (rd_mmse_re_ready),
    .rd_mmse_re_item   (rd_mmse_re_item),
    .mmse_lin_valid    (mmse_lin_valid),
    .mmse_idft_valid   (mmse_idft_valid),
    .mmse_white_valid  (mmse_white_valid),
    .mmse_white_ready  (mmse_white_ready),
    .mmse_white_item   (mmse_white_item),
    .out_valid         (out_valid),
    .group_start       (step_start[0]),
    .columns_push      (columns_push),
    .columns_ready     (columns_ready),
    .columns_read      (u_finish.pair_q != '0),
    .columns_valid     (columns_valid),
    .finish_push       (finish_push),
    .marker_push       (marker_valid_q[PIPE_LATENCY-1]),
    .result_push       (result_push),
    .result_ready      (result_ready),
    .result_valid      (result_valid),
    .result_head_marker(result_head.marker),
    .result_head_ctx   (result_head.ctx),
    .reserved          (reserved_q),
    .result_count      (result_count),
    .re_active         (re_active),
    .re_first          (re_first),
    .re_drop           (re_drop),
    .apply_valid       (apply_valid),
    .out_ready         (out_ready),
    .final_issue       (final_issue),
    .inverse_start     (step_start[NUM_LAYERS]),
    .inverse_layers    (step_layers[NUM_LAYERS]),
    .columns_layers    (columns_head.layers),
    .re_dfts           (re_dfts),
    .result_pop        (result_pop),
    .mode_ready        (mode_ready),
    .mode_valid        (mode_valid),
    .tag_push          (tag_push),
    .tag_ready         (tag_ready),
    .tag_valid         (tag_valid),
    .ginv_done         (ginv_done),
    .ginv_ready        (ginv_ready),
    .ginv_valid        (ginv_valid),
    .ginv_pop          (ginv_pop)
);

bind aly_mmse_gram aly_mmse_gram_checker #(
    .NUM_LAYERS  (NUM_LAYERS),
    .NUM_ANTENNAS(NUM_ANTENNAS),
    .UNITS       (UNITS),
    .PRODUCT_W   (PRODUCT_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .column_accept(column_accept),
    .column_layer (column_layer),
    .column_q     (column_q),
    .issue_valid  ({issue_tag[1].valid, issue_tag[0].valid}),
    .product_s1_q (product_s1_q),
    .capture      (capture_q),
    .group_layers (group_layers_q),
    .matrix_load  (matrix_load)
);

bind aly_mmse_finish aly_mmse_finish_checker #(
    .NUM_LAYERS      (NUM_LAYERS),
    .NUM_ANTENNAS    (NUM_ANTENNAS),
    .TERM_W          (TERM_W),
    .WEIGHT_PRODUCT_W(WEIGHT_PRODUCT_W)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .start              (start),
    .term_load          (phase_q[1]),
    .diag_load          (phase_q[DIAG_PHASE]),
    .bias_load          (phase_q[BIAS_PHASE]),
    .weight_product_load(pair_q != '0),
    .weight_load        (weight_round_q),
    .start_layers       (columns.layers),
    .group_layers       (group_layers_q),
    .term_s2_q          (term_s2_q),
    .diag               (diag),
    .bias_q             (bias_q),
    .vinv_q             (vinv_q),
    .weight_product_q   (weight_product_q),
    .weight_q           (weight_q)
);

bind aly_mmse_apply aly_mmse_apply_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS),
    .PRODUCT_W   (PRODUCT_W),
    .PARTIAL_W   (PARTIAL_W),
    .EQ_PRODUCT_W(EQ_PRODUCT_W),
    .PARTIALS    (PARTIALS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .accept_data    (accept_data),
    .accept_first   (accept_first),
    .group_layers   (group_context.layers),
    .product_load   ((tag_q[0].valid && tag_q[0].data) || product_half),
    .partial_load   (tag_q[1].valid && tag_q[1].data),
    .sum_load       (tag_q[2].valid && tag_q[2].data),
    .proj_load      (tag_q[3].valid && tag_q[3].data),
    .eq_load        (tag_q[4].valid && tag_q[4].data),
    .layers_s0      (context_s0_q.layers),
    .layers_s2      (context_s2_q.layers),
    .layers_s4      (context_s4_q.layers),
    .y_s0_q         (y_s0_q),
    .weight_q       (weight_q),
    .product_s1_q   (product_s1_q),
    .partial_s2_q   (partial_s2_q),
    .partial_s3_q   (partial_s3_q),
    .proj_s4_q      (proj_s4_q),
    .eq_product_s5_q(eq_product_s5_q)
);

bind aly_mmse_ginv aly_mmse_ginv_checker #(
    .NUM_LAYERS(NUM_LAYERS),
    .LANES     (LANES),
    .CYCLES    (CYCLES),
    .LATENCY   (aly_mmse_pkg::finish_latency(NUM_LAYERS)),
    .SHIFT     (SHIFT),
    .PRODUCT_W (PRODUCT_W),
    .TERM_W    (TERM_W),
    .SUM_W     (SUM_W)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .start_layers(start_layers),
    .phase_q     (phase_q),
    .product_q   (product_q),
    .term_q      (term_q),
    .sum_q       (sum_q)
);
