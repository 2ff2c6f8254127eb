rtl/bm_pkg.sv
rtl/bm_sync.sv
rtl/bm_ctrl_regs.sv
rtl/bm_ctrl_mode.sv
rtl/bm_ctrl.sv
dv/checkers/bm_ctrl_checker.sv
dv/checkers/bm_ctrl_bind.sv
dv/unit/ctrl/ctrl_if.sv
dv/common/bm_check_log_pkg.sv
dv/unit/ctrl/ctrl_tb_pkg.sv
dv/unit/ctrl/tb_ctrl.sv
dv/coverage/bm_ctrl_cover.sv
dv/coverage/bm_ctrl_cover_bind.sv
