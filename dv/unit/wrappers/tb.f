rtl/bm_ram_pkg.sv
rtl/bm_ram_1rw.sv
rtl/bm_ram_1r1w.sv
rtl/bm_clock_gate.sv
rtl/bm_sync.sv
rtl/bm_reset_sync.sv
dv/unit/wrappers/tb_ram_1rw_check.sv
dv/unit/wrappers/tb_ram_1r1w_check.sv
dv/unit/wrappers/tb_wrappers.sv
