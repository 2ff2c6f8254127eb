rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_fifo.sv
rtl/bm_aes_sbox.sv
rtl/bm_aes_round.sv
rtl/bm_aes_key_sched.sv
rtl/bm_gf128_mul.sv
rtl/bm_mac_keys.sv
rtl/bm_mac_mask.sv
rtl/bm_mac_check.sv
rtl/bm_mac_engine.sv
rtl/bm_mac_share.sv
dv/checkers/bm_mac_engine_checker.sv
dv/checkers/bm_mac_engine_bind.sv
dv/checkers/bm_mac_share_checker.sv
dv/checkers/bm_mac_share_bind.sv
dv/common/bm_crypto_pkg.sv
dv/common/bm_check_log_pkg.sv
dv/unit/mac_share/mac_share_if.sv
dv/unit/mac_share/mac_share_tb_pkg.sv
dv/unit/mac_share/tb_mac_share.sv
