rtl/bm_pkg.sv
rtl/bm_ram_pkg.sv
rtl/bm_tree_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_ram_1rw.sv
rtl/bm_ram_1r1w.sv
rtl/bm_fifo.sv
rtl/bm_rr_arb.sv
rtl/bm_meta_lookup.sv
rtl/bm_meta_mshr.sv
rtl/bm_meta_evict.sv
rtl/bm_meta_replay.sv
rtl/bm_meta_intake.sv
rtl/bm_meta_decide.sv
rtl/bm_meta_cache.sv
rtl/bm_tree_buffers.sv
rtl/bm_tree_launch.sv
rtl/bm_tree_walk.sv
rtl/bm_tree_engine.sv
rtl/bm_aes_sbox.sv
rtl/bm_aes_round.sv
rtl/bm_aes_key_sched.sv
rtl/bm_gf128_mul.sv
rtl/bm_mac_keys.sv
rtl/bm_mac_mask.sv
rtl/bm_mac_check.sv
rtl/bm_mac_engine.sv
dv/checkers/bm_meta_cache_checker.sv
dv/checkers/bm_meta_cache_bind.sv
dv/top/bm_tb_meta_view.sv
dv/checkers/bm_tree_engine_checker.sv
dv/checkers/bm_tree_engine_bind.sv
dv/checkers/bm_tree_progress_checker.sv
dv/checkers/bm_tree_progress_bind.sv
dv/common/bm_crypto_pkg.sv
dv/unit/tree_engine/tree_engine_tb_pkg.sv
dv/unit/tree_engine/tb_tree_engine.sv
