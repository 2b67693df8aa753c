rtl/pkg/aly_pkg.sv
rtl/qr/aly_arith_tables_pkg.sv
rtl/qr/aly_qr_pkg.sv
rtl/mmse/aly_mmse_pkg.sv
rtl/kb/aly_kb_pkg.sv
rtl/wr/aly_wr_pkg.sv
rtl/white/aly_white_pkg.sv
rtl/idft/aly_idft_tables_pkg.sv
rtl/idft/aly_idft_pkg.sv
rtl/common/aly_clock_gate.sv
rtl/common/aly_fifo.sv
rtl/common/aly_fifo_ram.sv
rtl/common/aly_skid.sv
rtl/common/aly_ram_1p.sv
rtl/common/aly_ram_1r1w.sv
rtl/common/aly_reset_sync.sv
rtl/common/aly_stream_fork.sv
rtl/common/aly_mix_lead.sv
rtl/common/aly_mix_follow.sv
rtl/cfg/aly_cfg.sv
rtl/cfg/aly_cfg_check.sv
rtl/cfg/aly_cfg_jobs.sv
rtl/cfg/aly_cfg_port.sv
rtl/cfg/aly_cfg_ring.sv
rtl/pm/aly_pm.sv
rtl/pm/aly_pm_gate.sv
rtl/pm/aly_pm_load.sv
rtl/pm/aly_pm_quiesce.sv
rtl/rd/aly_rd.sv
rtl/rd/aly_rd_chan.sv
rtl/rd/aly_rd_chan_cursor.sv
rtl/rd/aly_rd_fetch.sv
rtl/rd/aly_rd_hdr.sv
rtl/rd/aly_rd_norm.sv
rtl/rd/aly_rd_re.sv
rtl/rd/aly_rd_re_cursor.sv
rtl/qr/aly_qr.sv
rtl/qr/aly_qr_front.sv
rtl/qr/aly_qr_result.sv
rtl/qr/aly_qr_rotate.sv
rtl/qr/aly_qr_step.sv
rtl/qr/aly_qr_update.sv
rtl/qr/aly_recip.sv
rtl/qr/aly_rsqrt.sv
rtl/mmse/aly_mmse.sv
rtl/mmse/aly_mmse_products.sv
rtl/mmse/aly_mmse_apply.sv
rtl/mmse/aly_mmse_finish.sv
rtl/mmse/aly_mmse_ginv.sv
rtl/mmse/aly_mmse_gram.sv
rtl/mmse/aly_mmse_step_scale.sv
rtl/mmse/aly_mmse_step_lanes.sv
rtl/mmse/aly_mmse_step_update.sv
rtl/mmse/aly_mmse_step.sv
rtl/lin/aly_lin.sv
rtl/kb/aly_kb.sv
rtl/kb/aly_kb_array.sv
rtl/kb/aly_kb_collect.sv
rtl/kb/aly_kb_dispatch.sv
rtl/kb/aly_kb_expand.sv
rtl/kb/aly_kb_level.sv
rtl/kb/aly_kb_list.sv
rtl/kb/aly_kb_merge.sv
rtl/kb/aly_kb_order_fifo.sv
rtl/kb/aly_kb_prep.sv
rtl/llr/aly_llr.sv
rtl/white/aly_white.sv
rtl/white/aly_white_apply.sv
rtl/white/aly_white_cursor.sv
rtl/white/aly_white_mac.sv
rtl/white/aly_white_store.sv
rtl/white/aly_white_solve.sv
rtl/wr/aly_wr.sv
rtl/wr/aly_wr_demap.sv
rtl/wr/aly_wr_issue.sv
rtl/wr/aly_wr_packer.sv
rtl/wr/aly_wr_wdata.sv
rtl/idft/aly_idft.sv
rtl/idft/aly_idft_bank.sv
rtl/idft/aly_idft_drain.sv
rtl/idft/aly_idft_engine.sv
rtl/idft/aly_idft_lane.sv
rtl/idft/aly_idft_writeback.sv
rtl/top/aly_top.sv
