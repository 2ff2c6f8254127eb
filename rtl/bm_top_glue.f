rtl/bm_pkg.sv
rtl/bm_top_glue.sv
