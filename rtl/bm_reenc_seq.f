rtl/bm_pkg.sv
rtl/bm_clock_gate.sv
rtl/bm_rr_arb.sv
rtl/bm_reenc_seq_pick.sv
rtl/bm_reenc_seq_slot.sv
rtl/bm_reenc_seq_page.sv
rtl/bm_reenc_seq.sv
