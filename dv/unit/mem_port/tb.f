rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_fifo.sv
rtl/bm_rr_arb.sv
rtl/bm_id_queue.sv
rtl/bm_mem_port.sv
dv/checkers/bm_mem_port_checker.sv
dv/checkers/bm_mem_port_bind.sv
dv/unit/mem_port/mem_port_tb_pkg.sv
dv/unit/mem_port/mem_port_axi_mem.sv
dv/unit/mem_port/tb_mem_port.sv
