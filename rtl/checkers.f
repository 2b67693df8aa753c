rtl/checkers/aly_activity_counter.sv
rtl/checkers/aly_cfg_checker.sv
rtl/checkers/aly_fifo_checker.sv
rtl/checkers/aly_skid_checker.sv
rtl/checkers/aly_idft_checker.sv
rtl/checkers/aly_kb_array_checker.sv
rtl/checkers/aly_kb_checker.sv
rtl/checkers/aly_kb_tree_order_pkg.sv
rtl/checkers/aly_kb_level_checker.sv
rtl/checkers/aly_kb_list_checker.sv
rtl/checkers/aly_kb_order_checker.sv
rtl/checkers/aly_kb_prep_checker.sv
rtl/checkers/aly_lin_checker.sv
rtl/checkers/aly_llr_checker.sv
rtl/checkers/aly_mmse_checker.sv
rtl/checkers/aly_mmse_step_checker.sv
rtl/checkers/aly_mmse_gram_checker.sv
rtl/checkers/aly_mmse_finish_checker.sv
rtl/checkers/aly_mmse_apply_checker.sv
rtl/checkers/aly_mmse_ginv_checker.sv
rtl/checkers/aly_pm_checker.sv
rtl/checkers/aly_pm_load_checker.sv
rtl/checkers/aly_qr_checker.sv
rtl/checkers/aly_qr_rotate_checker.sv
rtl/checkers/aly_qr_step_checker.sv
rtl/checkers/aly_ram_checker.sv
rtl/checkers/aly_rd_checker.sv
rtl/checkers/aly_stream_fork_checker.sv
rtl/checkers/aly_mix_lead_checker.sv
rtl/checkers/aly_mix_follow_checker.sv
rtl/checkers/aly_white_checker.sv
rtl/checkers/aly_top_cover.sv
rtl/checkers/aly_wr_checker.sv
rtl/checkers/aly_cfg_bind.sv
rtl/checkers/aly_common_bind.sv
rtl/checkers/aly_idft_bind.sv
rtl/checkers/aly_kb_bind.sv
rtl/checkers/aly_lin_bind.sv
rtl/checkers/aly_llr_bind.sv
rtl/checkers/aly_mmse_bind.sv
rtl/checkers/aly_mmse_step_bind.sv
rtl/checkers/aly_pm_bind.sv
rtl/checkers/aly_qr_bind.sv
rtl/checkers/aly_qr_activity_bind.sv
rtl/checkers/aly_rd_bind.sv
rtl/checkers/aly_white_bind.sv
rtl/checkers/aly_wr_bind.sv
rtl/checkers/aly_top_bind.sv
