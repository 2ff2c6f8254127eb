-GCACHE_KB=4
rtl/bm_pkg.sv
rtl/bm_ram_pkg.sv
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
dv/checkers/bm_meta_cache_checker.sv
dv/checkers/bm_meta_cache_bind.sv
dv/top/bm_tb_meta_view.sv
dv/checkers/bm_meta_mshr_checker.sv
dv/checkers/bm_meta_mshr_bind.sv
dv/unit/meta_cache/meta_cache_if.sv
dv/unit/meta_cache/meta_cache_tb_pkg.sv
dv/unit/meta_cache/tb_meta_cache.sv
