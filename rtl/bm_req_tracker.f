rtl/bm_pkg.sv
rtl/bm_ram_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_trk_pkg.sv
rtl/bm_rr_arb.sv
rtl/bm_fifo.sv
rtl/bm_ram_1r1w.sv
rtl/bm_trk_cfg.sv
rtl/bm_trk_pick.sv
rtl/bm_trk_intake.sv
rtl/bm_trk_read_service.sv
rtl/bm_trk_rresp.sv
rtl/bm_trk_read_issue.sv
rtl/bm_trk_read.sv
rtl/bm_trk_wdata.sv
rtl/bm_trk_write_service.sv
rtl/bm_trk_write_slot.sv
rtl/bm_trk_write.sv
rtl/bm_req_tracker.sv
