// Flop enable counters of aly_qr and its shared blocks

// Each term lists width, copies and the number of copies that load on the
// edge, in the same order in all three lists.

bind aly_fifo aly_activity_counter #(
    .TERMS (4),
    .WIDTH ({32'(WIDTH), 32'(PTR_W), 32'(PTR_W), 32'(COUNT_W)}),
    .COPIES({32'(DEPTH), 32'(1), 32'(1), 32'(1)})
) u_activity (
    .clk  (clk),
    .rst_n(rst_n),
    .count({8'(push), 8'(push), 8'(pop), 8'(push != pop)})
);

bind aly_fifo_ram aly_activity_counter #(
    .TERMS (4),
    .WIDTH ({32'(PTR_W), 32'(PTR_W), 32'(COUNT_W), 32'(1)}),
    .COPIES({32'(1), 32'(1), 32'(1), 32'(1)})
) u_activity (
    .clk  (clk),
    .rst_n(rst_n),
    .count({8'(push), 8'(pop), 8'(push != pop), 8'(read || pop)})
);

// Arrays over 4,096 bits are RAM macros on ASAP7 and hold no flops.
bind aly_ram_1r1w aly_activity_counter #(
    .TERMS (2),
    .WIDTH ({32'(WIDTH), 32'(WIDTH)}),
    .COPIES({32'((DEPTH * WIDTH <= 4096) ? DEPTH : 0), 32'((DEPTH * WIDTH <= 4096) ? 1 : 0)})
) u_activity (
    .clk(clk),
    .rst_n(1'b1),
    .count({
      8'((DEPTH * WIDTH <= 4096) && write_enable), 8'((DEPTH * WIDTH <= 4096) && read_enable)
    })
);

bind aly_rsqrt aly_activity_counter #(
    .TERMS(6),
    .WIDTH({
      32'(5),
      32'(MANT_IN_W + aly_pkg::ARITH_EXP_W),
      32'(SEED_W + MANT_IN_W + aly_pkg::ARITH_EXP_W),
      32'(2 * SEED_W + MANT_IN_W + aly_pkg::ARITH_EXP_W),
      32'(RESID_W + SEED_W + aly_pkg::ARITH_EXP_W),
      32'(aly_pkg::RSQRT_MANT_W + aly_pkg::ARITH_EXP_W)
    }),
    .COPIES({32'(1), 32'(1), 32'(1), 32'(1), 32'(1), 32'(1)})
) u_activity (
    .clk  (clk),
    .rst_n(rst_n),
    .count({8'(1), 8'(in_valid), 8'(valid_q[0]), 8'(valid_q[1]), 8'(valid_q[2]), 8'(valid_q[3])})
);

bind aly_qr_front aly_activity_counter #(
    .TERMS(12),
    .WIDTH({
      32'(NUM_ANTENNAS * $bits(aly_pkg::sample_cplx_t)),
      32'($bits(group_tag_t)),
      32'(1),
      32'(1),
      32'(1),
      32'(1 + BEAT_W),
      32'(SPACE_W),
      32'(RESERVE_W),
      32'(aly_qr_pkg::BEAT_ROWS * $bits(aly_qr_pkg::work_cplx_t)),
      32'($bits(group_tag_t)),
      32'(3),
      32'(1)
    }),
    .COPIES({
      32'(2 * NUM_LAYERS),
      32'(2),
      32'(2),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(NUM_LAYERS),
      32'(1),
      32'(1),
      32'(1)
    })
) u_activity (
    .clk(clk),
    .rst_n(rst_n),
    .count({
      8'(in_fire && !rd_qr_chan_item.hdr.marker),
      8'(in_close),
      8'((in_close && !write_sel_q) || (stream_last && !read_sel_q))
          + 8'((in_close && write_sel_q) || (stream_last && read_sel_q)),
      8'(in_close),
      8'(stream_last),
      8'(stream_beat),
      8'(start || space_q != '0),
      8'(start != result_front_release),
      (stream_beat && !read_tag.hdr.marker) ?
          8'((int'(read_tag.layers) > NUM_LAYERS) ? NUM_LAYERS : int'(read_tag.layers)) : 8'(0),
      8'(start),
      8'(1),
      8'(in_fire)
    })
);

// The last step has one working column, which is its own pivot. Its Gram
// row, projections and slot enables are never read, so synthesis removes
// them and they are not counted here.
bind aly_qr_step aly_activity_counter #(
    .TERMS(27),
    .WIDTH({
      32'($bits(aly_qr_pkg::work_cplx_t)),
      32'(QUEUE_W + 1),
      32'(2 + WORKING),
      32'(GRAM_ROWS * aly_qr_pkg::PROD_W),
      32'(2 * GRAM_ROWS * aly_qr_pkg::PROD_W),
      32'(4),
      32'(1 + WORKING),
      32'(1 + WORKING),
      32'(aly_qr_pkg::ACC_W),
      32'(2 * aly_qr_pkg::ACC_W),
      32'(aly_pkg::RSQRT_IN_W),
      32'($bits(aly_qr_pkg::gram_cplx_t)),
      32'(2),
      32'(1 + ((WORKING > 1) ? WORKING : 0)),
      32'(1),
      32'(SLOT_W + aly_pkg::RSQRT_IN_W + ((WORKING > 1) ? REMAIN : 0) * $bits(
          aly_qr_pkg::gram_cplx_t
      )),
      32'(2 * aly_pkg::RSQRT_LATENCY),
      32'(XPROD_W + 2 * ((WORKING > 1) ? REMAIN : 0) * GPROD_W + aly_pkg::RSQRT_MANT_W + 5 + aly_pkg::INV_W + SLOT_W),
      32'(aly_pkg::TRI_W + ((WORKING > 1) ? REMAIN : 0) * $bits(
          aly_qr_pkg::proj_cplx_t
      ) + aly_pkg::RSQRT_MANT_W + 5 + aly_pkg::INV_W + SLOT_W),
      32'(2),
      32'(1),
      32'(1),
      32'(OUT_W),
      32'(ROW_PTR_W),
      32'(ROW_PTR_W),
      32'(1 + BEAT_W),
      32'(1)
    }),
    .COPIES({
      32'(GRAM_SERIAL ? QUEUE_DEPTH * WORKING : 0),
      32'(GRAM_SERIAL ? 1 : 0),
      32'(1),
      32'(WORKING),
      32'((WORKING > 1) ? PAIRS : 0),
      32'(1),
      32'(1),
      32'(1),
      32'(WORKING),
      32'((WORKING > 1) ? PAIRS : 0),
      32'(WORKING),
      32'((WORKING > 1) ? PAIRS : 0),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1)
    })
) u_activity (
    .clk(clk),
    .rst_n(rst_n),
    .count({
      8'($countones(queue_load) * $countones(in_slot_en)),
      8'(GRAM_SERIAL && gram_valid),
      8'(in_valid && in_first),
      gram_valid ? 8'($countones(in_slot_en)) : 8'(0),
      gram_valid ? 8'($countones(in_slot_en) * ($countones(in_slot_en) - 1) / 2) : 8'(0),
      8'(1),
      8'(gram_valid),
      8'(g1_valid_q && g1_last_q),
      g1_valid_q ? 8'($countones(g1_slot_en_q)) : 8'(0),
      g1_valid_q ? 8'($countones(g1_slot_en_q) * ($countones(g1_slot_en_q) - 1) / 2) : 8'(0),
      g2_done_q ? 8'($countones(g2_slot_en_q)) : 8'(0),
      g2_done_q ? 8'($countones(g2_slot_en_q) * ($countones(g2_slot_en_q) - 1) / 2) : 8'(0),
      8'(1),
      8'(g2_done_q),
      8'(s1_done_q),
      8'(s1_done_q && s1_active_q),
      8'(1),
      8'(rsqrt_out_valid),
      8'(p1_done_q && p1_active_q),
      8'(1),
      8'(wait_done_q[aly_pkg::RSQRT_LATENCY-1]),
      8'(p1_done_q),
      8'(p2_done_q),
      8'(row_write),
      8'(row_read),
      8'(seq_beat),
      8'(p2_done_q)
    })
);

// Besides the registers of the one-column step, the last-beat flags of the
// last step are not counted, because aly_qr_result takes no last flag.
bind aly_qr_update aly_activity_counter #(
    .TERMS(25),
    .WIDTH({
      32'((STEP + 1 < NUM_LAYERS) ? 3 : 2),
      32'(1),
      32'(1 + ((WORKING > 1) ? WORKING : 0)),
      32'(aly_pkg::RSQRT_MANT_W + 5 + ((WORKING > 1) ? SLOT_W + REMAIN * $bits(
          aly_qr_pkg::proj_cplx_t
      ) : 0)),
      32'(2 * aly_qr_pkg::BEAT_ROWS * QPROD_W),
      32'(5 + ((WORKING > 1) ? SLOT_W + REMAIN * $bits(aly_qr_pkg::proj_cplx_t) : 0)),
      32'(aly_qr_pkg::BEAT_ROWS * $bits(aly_qr_pkg::work_cplx_t)),
      32'((STEP + 1 < NUM_LAYERS) ? 3 : 2),
      32'(1),
      32'(1 + ((WORKING > 1) ? WORKING : 0)),
      32'(aly_qr_pkg::BEAT_ROWS * $bits(aly_qr_pkg::qvec_cplx_t)),
      32'((WORKING > 1) ? SLOT_W + REMAIN * $bits(aly_qr_pkg::proj_cplx_t) : 0),
      32'(aly_qr_pkg::BEAT_ROWS * $bits(aly_qr_pkg::work_cplx_t)),
      32'((STEP + 1 < NUM_LAYERS) ? 3 : 2),
      32'(1),
      32'(1 + ((WORKING > 1) ? WORKING : 0)),
      32'(2 * aly_qr_pkg::BEAT_ROWS * RQ_W + aly_qr_pkg::BEAT_ROWS * $bits(
          aly_qr_pkg::work_cplx_t
      )),
      32'(aly_qr_pkg::BEAT_ROWS * $bits(aly_qr_pkg::work_cplx_t)),
      32'(aly_qr_pkg::BEAT_ROWS * $bits(aly_qr_pkg::work_cplx_t)),
      32'((STEP + 1 < NUM_LAYERS) ? 3 : 2),
      32'(1),
      32'((WORKING > 1) ? REMAIN : 0),
      32'(aly_qr_pkg::BEAT_ROWS * $bits(aly_qr_pkg::work_cplx_t)),
      32'(aly_qr_pkg::BEAT_ROWS * $bits(aly_qr_pkg::work_cplx_t)),
      32'((STEP + 1 < NUM_LAYERS) ? 3 : 2)
    }),
    .COPIES({
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(NUM_LAYERS - ((WORKING > 1) ? 0 : 1)),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(NUM_LAYERS - ((WORKING > 1) ? 0 : 1)),
      32'(1),
      32'(1),
      32'(1),
      32'(WORKING - 1),
      32'(1),
      32'(NUM_LAYERS - WORKING),
      32'(1),
      32'(1),
      32'(1),
      32'(WORKING - 1),
      32'(NUM_LAYERS - WORKING + 1),
      32'(1)
    })
) u_activity (
    .clk(clk),
    .rst_n(rst_n),
    .count({
      8'(1),
      8'(in_valid),
      8'(in_first),
      8'(in_first && in_active),
      8'(u0_valid_q && u0_active_q),
      8'(u0_valid_q && u0_first_q && u0_active_q),
      u0_valid_q ? 8'((WORKING > 1) ? $countones(
          u0_slot_en_q
      ) : 0) + (u0_ant_q ? 8'(NUM_LAYERS - WORKING) : 8'(0)) : 8'(0),
      8'(1),
      8'(u0_valid_q),
      8'(u0_valid_q && u0_first_q),
      8'(u1_valid_q && u1_active_q),
      8'(u1_valid_q && u1_first_q && u1_active_q),
      u1_valid_q ? 8'((WORKING > 1) ? $countones(
          u1_slot_en_q
      ) : 0) + (u1_ant_q ? 8'(NUM_LAYERS - WORKING) : 8'(0)) : 8'(0),
      8'(1),
      8'(u1_valid_q),
      8'(u1_valid_q && u1_first_q),
      u2_valid_q ? 8'($countones(u2_slot_en_q)) - 8'(u2_slot_en_q[0]) : 8'(0),
      8'(u2_valid_q && u2_active_q && u2_ant_q),
      (u2_valid_q && u2_ant_q) ? 8'(NUM_LAYERS - WORKING) : 8'(0),
      8'(1),
      8'(u2_valid_q),
      8'(u2_valid_q && u2_first_q),
      u3_valid_q ? 8'($countones(u3_remain_en_q)) : 8'(0),
      (u3_valid_q && u3_ant_q) ? 8'(NUM_LAYERS - WORKING + 1) : 8'(0),
      8'(1)
    })
);

bind aly_qr_result aly_activity_counter #(
    .TERMS(10),
    .WIDTH({
      32'($bits(aly_qr_pkg::qr_tri_t)),
      32'(aly_qr_pkg::BEAT_ROWS * $bits(aly_qr_pkg::qvec_cplx_t)),
      32'(BEAT_W),
      32'(1),
      32'(NUM_LAYERS),
      32'(1),
      32'(PTR_W),
      32'(PTR_W),
      32'(COUNT_W),
      32'(1)
    }),
    .COPIES({
      32'(1),
      32'(NUM_LAYERS * ANT_BEATS),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1)
    })
) u_activity (
    .clk(clk),
    .rst_n(rst_n),
    .count({
      8'(in_valid && in_first),
      !in_valid ? 8'(0) : in_first ? 8'($countones(
          in_present
      )) : collecting_q ? 8'($countones(
          present_q
      )) : 8'(0),
      8'((in_valid && in_first && !(in_meta.hdr.marker || ANT_BEATS == 1))
          || (in_valid && !in_first && collecting_q && beat_q != BEAT_W'(ANT_BEATS - 1))),
      8'(in_valid && (in_first || (collecting_q && beat_q == BEAT_W'(ANT_BEATS - 1)))),
      8'(in_valid && in_first),
      8'(1),
      8'(write_q),
      8'(head_valid_q && head_release),
      8'(write_q != (head_valid_q && head_release)),
      8'(read || head_release)
    })
);

bind aly_qr_rotate aly_activity_counter #(
    .TERMS(16),
    .WIDTH({
      32'(1),
      32'(COUNT_W),
      32'(1),
      32'(1),
      32'(2),
      32'(NUM_ANTENNAS * $bits(aly_pkg::sample_cplx_t)),
      32'($bits(rot_tag_t)),
      32'(2 * CPROD_W * HALF),
      32'(3),
      32'($bits(rot_tag_t)),
      32'(2 * ROT_ACC_W),
      32'(1),
      32'($bits(rot_tag_t)),
      32'(RESERVE_W),
      32'(PASS_GROUPS_W),
      32'(1)
    }),
    .COPIES({
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(1),
      32'(NUM_LAYERS),
      32'(1),
      32'(1),
      32'(NUM_LAYERS),
      32'(1),
      32'(1),
      32'(1),
      32'(NUM_CTX),
      32'(NUM_CTX)
    })
) u_activity (
    .clk(clk),
    .rst_n(rst_n),
    .count({
      8'((accept_rotate && group_end) || (a_valid_q && a_rotate_q && a_second_q && a_release_q)),
      8'((accept_rotate && (group_end || !in_job.mode_dfts)) || discard
          || (accept_pass && (in_qr || in_pass))),
      8'(1),
      8'(stage_free),
      8'(stage_free && accept),
      8'(accept_rotate),
      8'(accept),
      (a_valid_q && a_rotate_q) ?
          8'((int'(tag_a.layers) > NUM_LAYERS) ? NUM_LAYERS : int'(tag_a.layers)) : 8'(0),
      8'(1),
      8'(a_last),
      8'($countones(lane_en_b)),
      8'(1),
      8'(b_valid_q && b_last_q),
      8'(accept != out_pop),
      8'(pass_marker) + 8'(pass_group_close) + 8'(pass_start),
      8'(pass_marker || (pass_chan_accept && rd_qr_chan_item.hdr.marker))
    })
);
