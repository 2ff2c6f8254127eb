rtl/bm_pkg.sv
rtl/bm_reset_sync.sv
rtl/bm_top_glue.sv
