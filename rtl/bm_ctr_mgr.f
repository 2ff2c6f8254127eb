rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_rr_arb.sv
rtl/bm_ctr_mgr.sv
