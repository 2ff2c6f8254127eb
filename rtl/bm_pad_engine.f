rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_aes_sbox.sv
rtl/bm_aes_round.sv
rtl/bm_aes_key_sched.sv
rtl/bm_pad_engine.sv
