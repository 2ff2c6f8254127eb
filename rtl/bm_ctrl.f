rtl/bm_pkg.sv
rtl/bm_sync.sv
rtl/bm_ctrl_regs.sv
rtl/bm_ctrl_mode.sv
rtl/bm_ctrl.sv
