// Checker binds for the K-best engines and array

bind aly_kb aly_kb_checker #(
    .NUM_LAYERS(NUM_LAYERS),
    .KBEST_MAX (KBEST_MAX),
    .ENGINE    (ENGINE),
    .OUT_DEPTH (OUT_DEPTH)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .gate_open       (gate_open),
    .busy            (busy),
    .freeze_q        (freeze_q),
    .out_count       (u_list.lists_q),
    .disp_kb_valid   (disp_kb_valid),
    .disp_kb_ready   (disp_kb_ready),
    .disp_kb_vector  (disp_kb_vector),
    .kb_coll_valid   (kb_coll_valid),
    .kb_coll_ready   (kb_coll_ready),
    .kb_coll_list    (kb_coll_list),
    .level_busy      (stage_busy[LEVELS-1:0]),
    .seed_absent_load(u_prep.seed_go[1] ? ~u_prep.present[1] : '0),
    .seed_terms      (u_prep.seed_terms_q)
);

bind aly_kb_level aly_kb_level_checker #(
    .LEVEL        (LEVEL),
    .PARENTS      (PARENTS),
    .LEVEL_STORES (LEVEL_STORES),
    .EARLY_RESERVE(EARLY_RESERVE)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .run              (run),
    .busy             (busy),
    .occupancy_q      (occupancy_q),
    .active_q         (active_q),
    .merge_valid      (merge_valid),
    .merge_slot       (merge_slot),
    .merge_pair       (merge_pair),
    .merge_in_valid   (u_merge.in_valid),
    .merge_leaf       (leaf),
    .merge_final_valid(final_valid),
    .emitted_next     (emitted_next),
    .target_q         (target_q),
    .expand_lane_valid(expand_lane_valid),
    .expand_slot      (expand_slot),
    .expand_store     (expand_store),
    .expand_rank      (expand_rank),
    .complete_q       (complete_q),
    .absent_in        (run && |up_lane_valid && in_row.points == 5'd1),
    .terms_q          ({u_expand.terms_q[1], u_expand.terms_q[0]}),
    .absent_update    (run && update && points_q[merge_slot] == 5'd1),
    .unit_q           (unit_q),
    .reserve          (reserve),
    .finish           (finish),
    .launch           (launch),
    .up_forward_valid (up_forward_valid),
    .expand_done      (expand_done),
    .round_final      (round_final),
    .take_first       (take_first),
    .take_second      (take_second),
    .update           (update),
    .update_present   (update_present),
    .update_q_0       (update_q[0]),
    .update_q_1       (update_q[1]),
    .update_same_1    (update_same_q[1]),
    .update_absent_0  (update_absent_q[0]),
    .path_write       (path_write),
    .path_read        (path_read)
);

bind aly_kb_array aly_kb_array_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .qr_disp_valid   (qr_disp_valid),
    .qr_disp_ready   (qr_disp_ready),
    .qr_disp_item    (qr_disp_item),
    .lin_disp_valid  (lin_disp_valid),
    .lin_disp_ready  (lin_disp_ready),
    .lin_disp_item   (lin_disp_item),
    .lin_head        (u_dispatch.lin_item),
    .array_llr_valid (array_llr_valid),
    .array_llr_ready (array_llr_ready),
    .array_llr_item  (array_llr_item),
    .engine_gate_open(engine_gate_open),
    .disp_kb_valid   (disp_kb_valid),
    .disp_kb_ready   (disp_kb_ready),
    .disp_kb_vector  (disp_kb_vector),
    .take            (u_collect.take),
    .order           (disp_coll_order),
    .list            (u_collect.list),
    .order_head_room (u_dispatch.u_order.head_ready || !u_dispatch.u_order.read_pending_q)
);
