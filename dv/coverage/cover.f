dv/coverage/bm_top_cover.sv
dv/coverage/bm_tracker_cover.sv
dv/coverage/bm_tree_wb_cover.sv
dv/coverage/bm_ctrl_cover.sv
dv/coverage/bm_cover_bind.sv
dv/coverage/bm_ctrl_cover_bind.sv
