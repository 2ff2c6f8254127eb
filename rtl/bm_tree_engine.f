rtl/bm_pkg.sv
rtl/bm_ram_pkg.sv
rtl/bm_tree_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_ram_1r1w.sv
rtl/bm_fifo.sv
rtl/bm_tree_buffers.sv
rtl/bm_tree_launch.sv
rtl/bm_tree_walk.sv
rtl/bm_tree_engine.sv
