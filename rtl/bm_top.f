rtl/bm_pkg.sv
rtl/bm_trk_pkg.sv
rtl/bm_tree_pkg.sv
rtl/bm_ram_pkg.sv
rtl/bm_ram_1rw.sv
rtl/bm_ram_1r1w.sv
rtl/bm_clock_gate.sv
rtl/bm_sync.sv
rtl/bm_reset_sync.sv
rtl/bm_fifo.sv
rtl/bm_rr_arb.sv
rtl/bm_id_queue.sv
rtl/bm_aes_sbox.sv
rtl/bm_aes_round.sv
rtl/bm_aes_key_sched.sv
rtl/bm_pad_engine.sv
rtl/bm_pad_share.sv
rtl/bm_gf128_mul.sv
rtl/bm_mac_keys.sv
rtl/bm_mac_mask.sv
rtl/bm_mac_check.sv
rtl/bm_mac_engine.sv
rtl/bm_mac_share.sv
rtl/bm_ctr_mgr.sv
rtl/bm_meta_replay.sv
rtl/bm_meta_intake.sv
rtl/bm_meta_decide.sv
rtl/bm_meta_lookup.sv
rtl/bm_meta_mshr.sv
rtl/bm_meta_evict.sv
rtl/bm_meta_cache.sv
rtl/bm_tree_buffers.sv
rtl/bm_tree_launch.sv
rtl/bm_tree_walk.sv
rtl/bm_tree_engine.sv
rtl/bm_reenc_seq_pick.sv
rtl/bm_reenc_seq_slot.sv
rtl/bm_reenc_seq.sv
rtl/bm_mem_port.sv
rtl/bm_trk_pick.sv
rtl/bm_trk_intake.sv
rtl/bm_trk_read_service.sv
rtl/bm_trk_read.sv
rtl/bm_trk_rresp.sv
rtl/bm_trk_wdata.sv
rtl/bm_trk_write_service.sv
rtl/bm_trk_write.sv
rtl/bm_req_tracker.sv
rtl/bm_ctrl_regs.sv
rtl/bm_ctrl_mode.sv
rtl/bm_ctrl.sv
rtl/bm_top.sv
