rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_fifo.sv
rtl/bm_rr_arb.sv
rtl/bm_aes_sbox.sv
rtl/bm_aes_round.sv
rtl/bm_aes_key_sched.sv
rtl/bm_pad_engine.sv
rtl/bm_gf128_mul.sv
rtl/bm_mac_keys.sv
rtl/bm_mac_mask.sv
rtl/bm_mac_check.sv
rtl/bm_mac_engine.sv
rtl/bm_reenc_seq_pick.sv
rtl/bm_reenc_seq_slot.sv
rtl/bm_reenc_seq_page.sv
rtl/bm_reenc_seq.sv
dv/checkers/bm_pad_engine_checker.sv
dv/checkers/bm_pad_engine_bind.sv
dv/checkers/bm_mac_engine_checker.sv
dv/checkers/bm_mac_engine_bind.sv
dv/checkers/bm_reenc_seq_checker.sv
dv/checkers/bm_reenc_seq_bind.sv
dv/checkers/bm_reenc_seq_pick_checker.sv
dv/checkers/bm_reenc_seq_pick_bind.sv
dv/common/bm_crypto_pkg.sv
dv/common/bm_check_log_pkg.sv
dv/unit/reenc_seq/reenc_seq_if.sv
dv/unit/reenc_seq/reenc_seq_tb_pkg.sv
dv/unit/reenc_seq/tb_reenc_seq.sv
