rtl/bm_pkg.sv
rtl/bm_pad_share.sv
