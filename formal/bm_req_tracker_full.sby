# Whole request tracker at 4 read trackers, two of its write trackers in use and two IDs, with
# free counter, pad, MAC, cache and memory sides.
# bmc: bounded at 10 cycles (steps 0 to 9 from reset), run by make formal.
# deep: bounded at 12 cycles, run by hand (sby -f bm_req_tracker_full.sby deep).
# cover: the checked cases are reachable. A read behind a pending write to its line is accepted
# at step 4, a write's first counter request comes at step 7, the first OKAY B at step 10 and a
# write's first increment at step 11.
[tasks]
bmc default
deep
cover

[options]
bmc: mode bmc
bmc: depth 10
deep: mode bmc
deep: depth 12
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
deep: abc bmc3
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -G NUM_READ_TRACKERS=4 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
prep -top bm_req_tracker_full_props
memory_map
opt -fast

[files]
../rtl/bm_pkg.sv
../rtl/bm_ram_pkg.sv
../rtl/bm_trk_pkg.sv
bm_clock_gate_open.sv
../rtl/bm_rr_arb.sv
../rtl/bm_fifo.sv
../rtl/bm_ram_1r1w.sv
../rtl/bm_trk_cfg.sv
../rtl/bm_trk_pick.sv
../rtl/bm_trk_intake.sv
../rtl/bm_trk_read_service.sv
../rtl/bm_trk_rresp.sv
../rtl/bm_trk_read_issue.sv
../rtl/bm_trk_read.sv
../rtl/bm_trk_wdata.sv
../rtl/bm_trk_write_service.sv
../rtl/bm_trk_write_slot.sv
../rtl/bm_trk_write.sv
../rtl/bm_req_tracker.sv
bm_req_tracker_full_props.sv
