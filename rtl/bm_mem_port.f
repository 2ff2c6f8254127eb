rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_fifo.sv
rtl/bm_rr_arb.sv
rtl/bm_id_queue.sv
rtl/bm_mem_port.sv
