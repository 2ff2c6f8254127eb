# Whole request tracker at 4 read trackers, two of its write trackers in use and two IDs.
# bmc: free counter, pad, MAC, cache and memory sides, bounded at 10 cycles (steps 0 to 9), run
# by make formal. The other tasks are run by hand.
# deep: the bmc task at 12 cycles. cover: the free-side cases are reachable. A read behind a
# pending write to its line is accepted at step 4, a write's first counter request comes at
# step 7, the first OKAY B at step 10 and a write's first increment at step 11.
# progress: prompt sides and one request, raised in steps 1 to 3 and taken by step 4, answered
# within 16 cycles, bounded at 21 cycles. It fails: a write with half strobes on a beat has no
# B 16 cycles after it was taken.
# sequence: prompt sides and two requests, a write, its increment and a read of its line accepted
# behind it and answered. Not reached within 36 cycles.
[tasks]
bmc default
progress
deep
cover
sequence

[options]
bmc: mode bmc
bmc: depth 10
progress: mode bmc
progress: depth 21
deep: mode bmc
deep: depth 12
cover: mode cover
cover: depth 16
sequence: mode cover
sequence: depth 40

[engines]
bmc: abc bmc3
progress: abc bmc3
deep: abc bmc3
cover: smtbmc yices
sequence: smtbmc yices

[script]
bmc: read_slang --no-synthesis-define -G NUM_READ_TRACKERS=4 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
deep: read_slang --no-synthesis-define -G NUM_READ_TRACKERS=4 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
cover: read_slang --no-synthesis-define -G NUM_READ_TRACKERS=4 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
progress: read_slang --no-synthesis-define -DPROMPT_SIDES -DREQUEST_LIMIT=1 -DREQUEST_WINDOW=3 -DREAD_BOUND=16 -DWRITE_BOUND=16 -G NUM_READ_TRACKERS=4 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
sequence: read_slang --no-synthesis-define -DPROMPT_SIDES -DREQUEST_LIMIT=2 -DREQUEST_WINDOW=3 -DREAD_BOUND=255 -DWRITE_BOUND=255 -G NUM_READ_TRACKERS=4 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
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
