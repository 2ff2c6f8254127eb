rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_aes_sbox.sv
rtl/bm_aes_round.sv
rtl/bm_aes_key_sched.sv
rtl/bm_pad_engine.sv
dv/checkers/bm_pad_engine_checker.sv
dv/checkers/bm_pad_engine_bind.sv
dv/common/bm_crypto_pkg.sv
dv/common/bm_check_log_pkg.sv
dv/unit/pad_engine/pad_engine_if.sv
dv/unit/pad_engine/pad_engine_tb_pkg.sv
dv/unit/pad_engine/tb_pad_engine.sv
