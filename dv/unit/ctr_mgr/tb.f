rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_rr_arb.sv
rtl/bm_ctr_mgr.sv
dv/checkers/bm_ctr_mgr_checker.sv
dv/checkers/bm_ctr_mgr_bind.sv
dv/unit/ctr_mgr/tb_ctr_mgr.sv
