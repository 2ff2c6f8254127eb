-f rtl/bm_top.f
+incdir+dv/top
+define+BM_TB_TREE_VIEWS
dv/common/bm_crypto_pkg.sv
dv/top/bm_tb_limit_pkg.sv
dv/top/bm_tb_clock_if.sv
dv/top/bm_tb_axi_if.sv
dv/top/bm_tb_apb_if.sv
dv/top/bm_tb_key_if.sv
dv/top/bm_tb_power_pkg.sv
dv/top/bm_tb_pkg.sv
dv/top/bm_tb_pad_probe.sv
dv/top/bm_tb_power_probe.sv
dv/top/bm_tb_ram_probe.sv
dv/top/bm_tb_buffer_view.sv
dv/top/bm_tb_meta_view.sv
dv/top/bm_tb_tree_view.sv
dv/checkers/bm_pad_engine_checker.sv
dv/checkers/bm_pad_engine_bind.sv
dv/checkers/bm_mac_engine_checker.sv
dv/checkers/bm_mac_engine_bind.sv
dv/checkers/bm_mem_port_checker.sv
dv/checkers/bm_mem_port_bind.sv
dv/checkers/bm_ctr_mgr_checker.sv
dv/checkers/bm_ctr_mgr_bind.sv
dv/checkers/bm_ctrl_checker.sv
dv/checkers/bm_ctrl_bind.sv
dv/checkers/bm_meta_cache_checker.sv
dv/checkers/bm_meta_cache_bind.sv
dv/checkers/bm_meta_mshr_checker.sv
dv/checkers/bm_meta_mshr_bind.sv
dv/checkers/bm_meta_merge_checker.sv
dv/checkers/bm_meta_merge_bind.sv
dv/checkers/bm_req_tracker_checker.sv
dv/checkers/bm_req_tracker_bind.sv
dv/checkers/bm_req_tracker_progress_checker.sv
dv/checkers/bm_req_tracker_progress_bind.sv
dv/checkers/bm_trk_write_checker.sv
dv/checkers/bm_trk_write_bind.sv
dv/checkers/bm_pad_share_checker.sv
dv/checkers/bm_pad_share_bind.sv
dv/checkers/bm_mac_share_checker.sv
dv/checkers/bm_mac_share_bind.sv
dv/checkers/bm_tree_engine_checker.sv
dv/checkers/bm_tree_engine_bind.sv
dv/checkers/bm_tree_progress_checker.sv
dv/checkers/bm_tree_progress_bind.sv
dv/checkers/bm_reenc_seq_checker.sv
dv/checkers/bm_reenc_seq_bind.sv
dv/checkers/bm_reenc_seq_pick_checker.sv
dv/checkers/bm_reenc_seq_pick_bind.sv
dv/checkers/bm_top_checker.sv
dv/checkers/bm_top_bind.sv
dv/top/tb_top.sv
