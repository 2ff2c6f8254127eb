rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_aes_sbox.sv
rtl/bm_aes_round.sv
rtl/bm_aes_key_sched.sv
rtl/bm_pad_engine.sv
rtl/bm_pad_share.sv
dv/checkers/bm_pad_engine_checker.sv
dv/checkers/bm_pad_engine_bind.sv
dv/checkers/bm_pad_share_checker.sv
dv/checkers/bm_pad_share_bind.sv
dv/common/bm_crypto_pkg.sv
dv/common/bm_check_log_pkg.sv
dv/unit/pad_share/pad_share_if.sv
dv/unit/pad_share/pad_share_tb_pkg.sv
dv/unit/pad_share/tb_pad_share.sv
