+define+SYNTHESIS
dv/macros/ICGx1_ASAP7_75t_R.sv
dv/macros/bm_fakeram_model.sv
dv/macros/bm_fakeregfile_model.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
rtl/bm_ram_pkg.sv
rtl/bm_ram_1rw.sv
rtl/bm_ram_1r1w.sv
rtl/bm_clock_gate.sv
rtl/bm_sync.sv
rtl/bm_reset_sync.sv
dv/unit/wrappers/tb_ram_1rw_check.sv
dv/unit/wrappers/tb_ram_1r1w_check.sv
dv/unit/wrappers/tb_wrappers.sv
