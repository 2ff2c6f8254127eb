rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_mac_share.sv
