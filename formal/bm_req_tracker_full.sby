# Whole request tracker. make formal runs bmc, order_bmc, progress_short and answered, the others
# are by hand.
# bmc: 4 read trackers, two write trackers in use, two IDs, free counter, pad, MAC, cache and
# memory sides, bounded at 10 cycles. deep: the same at 12 cycles. cover: its cases are reachable.
# The other tasks have prompt sides (every side answers in the first cycle it may), 2 read
# trackers, ID 0, one protected and one pass-through line and one write at a time.
# sequence: a single-beat write, its increment (step 10) and a read of its line accepted behind
# it (step 3) and answered. The write's B comes at step 39 and the read is not answered within
# 40 cycles, so the task fails. order_bmc: the ordering checks of the same build, 16 cycles.
# latency: one request of any kind, to see its response. progress_short: one request, taken by
# step 4, bounds of 16 cycles for a protected read, 8 for a pass-through read and 12 for a
# pass-through write, proved at 21 cycles. progress: the same with 40 for a full write and 52
# for a partial write, which needs 57 cycles and has not been run to the end.
# order_prove: the ordering checks without response time, unbounded by PDR, with the requests of
# order_bmc. order_prove_any: the same with requests in any cycle. Neither has been decided.
# order_deep: the checks of order_prove bounded at 48 cycles, past the answered read.
# answered: a write and then a read of its line, the read waits for the write's downstream B and
# is answered (step 47). The search starts at step 40, since a full run found nothing earlier.
[tasks]
bmc default
deep
cover
sequence
order_bmc
order_prove
order_prove_any
order_deep
answered
latency
progress_short
progress

[options]
bmc: mode bmc
bmc: depth 10
deep: mode bmc
deep: depth 12
cover: mode cover
cover: depth 16
sequence: mode cover
sequence: depth 40
order_bmc: mode bmc
order_bmc: depth 16
order_prove: mode prove
order_prove: timeout 1800
order_prove_any: mode prove
order_prove_any: timeout 1800
order_deep: mode bmc
order_deep: depth 48
answered: mode cover
answered: depth 52
answered: skip 40
answered: timeout 1200
latency: mode cover
latency: depth 40
progress_short: mode bmc
progress_short: depth 21
progress: mode bmc
progress: depth 57

[engines]
bmc: abc bmc3
deep: abc bmc3
cover: smtbmc yices
sequence: smtbmc yices
order_bmc: abc bmc3
order_prove: abc pdr
order_prove_any: abc pdr
order_deep: abc bmc3
answered: smtbmc yices
latency: smtbmc yices
progress_short: abc bmc3
progress: abc bmc3

[script]
bmc: read_slang --no-synthesis-define -G NUM_READ_TRACKERS=4 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
deep: read_slang --no-synthesis-define -G NUM_READ_TRACKERS=4 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
cover: read_slang --no-synthesis-define -G NUM_READ_TRACKERS=4 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
sequence: read_slang --no-synthesis-define -DPROMPT_SIDES -DSMALL_REQUESTS -G NUM_READ_TRACKERS=2 -DSINGLE_BEAT -DREQUEST_LIMIT=2 -DREQUEST_WINDOW=3 -DREAD_BOUND=255 -DPASS_READ_BOUND=255 -DFULL_WRITE_BOUND=255 -DPARTIAL_WRITE_BOUND=255 -DPASS_WRITE_BOUND=255 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w_free.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
answered: read_slang --no-synthesis-define -DPROMPT_SIDES -DSMALL_REQUESTS -G NUM_READ_TRACKERS=2 -DSINGLE_BEAT -DANSWERED_READ -DORDER_ONLY -DREQUEST_LIMIT=2 -DREQUEST_WINDOW=3 -DREAD_BOUND=255 -DPASS_READ_BOUND=255 -DFULL_WRITE_BOUND=255 -DPARTIAL_WRITE_BOUND=255 -DPASS_WRITE_BOUND=255 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w_free.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
order_bmc: read_slang --no-synthesis-define -DPROMPT_SIDES -DSMALL_REQUESTS -G NUM_READ_TRACKERS=2 -DSINGLE_BEAT -DREQUEST_LIMIT=2 -DREQUEST_WINDOW=3 -DREAD_BOUND=255 -DPASS_READ_BOUND=255 -DFULL_WRITE_BOUND=255 -DPARTIAL_WRITE_BOUND=255 -DPASS_WRITE_BOUND=255 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w_free.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
order_prove: read_slang --no-synthesis-define -DPROMPT_SIDES -DSMALL_REQUESTS -G NUM_READ_TRACKERS=2 -DSINGLE_BEAT -DORDER_ONLY -DREQUEST_LIMIT=2 -DREQUEST_WINDOW=3 -DREAD_BOUND=255 -DPASS_READ_BOUND=255 -DFULL_WRITE_BOUND=255 -DPARTIAL_WRITE_BOUND=255 -DPASS_WRITE_BOUND=255 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w_free.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
order_deep: read_slang --no-synthesis-define -DPROMPT_SIDES -DSMALL_REQUESTS -G NUM_READ_TRACKERS=2 -DSINGLE_BEAT -DORDER_ONLY -DREQUEST_LIMIT=2 -DREQUEST_WINDOW=3 -DREAD_BOUND=255 -DPASS_READ_BOUND=255 -DFULL_WRITE_BOUND=255 -DPARTIAL_WRITE_BOUND=255 -DPASS_WRITE_BOUND=255 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w_free.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
order_prove_any: read_slang --no-synthesis-define -DPROMPT_SIDES -DSMALL_REQUESTS -G NUM_READ_TRACKERS=2 -DSINGLE_BEAT -DORDER_ONLY -DANY_TIME -DREQUEST_LIMIT=2 -DREQUEST_WINDOW=3 -DREAD_BOUND=255 -DPASS_READ_BOUND=255 -DFULL_WRITE_BOUND=255 -DPARTIAL_WRITE_BOUND=255 -DPASS_WRITE_BOUND=255 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w_free.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
latency: read_slang --no-synthesis-define -DPROMPT_SIDES -DSMALL_REQUESTS -G NUM_READ_TRACKERS=2 -DREQUEST_LIMIT=1 -DREQUEST_WINDOW=3 -DREAD_BOUND=255 -DPASS_READ_BOUND=255 -DFULL_WRITE_BOUND=255 -DPARTIAL_WRITE_BOUND=255 -DPASS_WRITE_BOUND=255 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w_free.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
progress_short: read_slang --no-synthesis-define -DPROMPT_SIDES -DSMALL_REQUESTS -G NUM_READ_TRACKERS=2 -DREQUEST_LIMIT=1 -DREQUEST_WINDOW=3 -DREAD_BOUND=16 -DPASS_READ_BOUND=8 -DFULL_WRITE_BOUND=40 -DPARTIAL_WRITE_BOUND=52 -DPASS_WRITE_BOUND=12 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w_free.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
progress: read_slang --no-synthesis-define -DPROMPT_SIDES -DSMALL_REQUESTS -G NUM_READ_TRACKERS=2 -DREQUEST_LIMIT=1 -DREQUEST_WINDOW=3 -DREAD_BOUND=16 -DPASS_READ_BOUND=8 -DFULL_WRITE_BOUND=40 -DPARTIAL_WRITE_BOUND=52 -DPASS_WRITE_BOUND=12 bm_pkg.sv bm_ram_pkg.sv bm_trk_pkg.sv bm_clock_gate_open.sv bm_rr_arb.sv bm_fifo.sv bm_ram_1r1w_free.sv bm_trk_cfg.sv bm_trk_pick.sv bm_trk_intake.sv bm_trk_read_service.sv bm_trk_rresp.sv bm_trk_read_issue.sv bm_trk_read.sv bm_trk_wdata.sv bm_trk_write_service.sv bm_trk_write_slot.sv bm_trk_write.sv bm_req_tracker.sv bm_req_tracker_full_props.sv --top bm_req_tracker_full_props
prep -top bm_req_tracker_full_props
sequence: flatten
answered: flatten
sequence: setundef -undriven -anyseq w:*free_data*
answered: setundef -undriven -anyseq w:*free_data*
order_bmc: flatten
order_prove: flatten
order_deep: flatten
order_prove_any: flatten
order_bmc: setundef -undriven -anyseq w:*free_data*
order_prove: setundef -undriven -anyseq w:*free_data*
order_deep: setundef -undriven -anyseq w:*free_data*
order_prove_any: setundef -undriven -anyseq w:*free_data*
latency: flatten
latency: setundef -undriven -anyseq w:*free_data*
progress_short: flatten
progress_short: setundef -undriven -anyseq w:*free_data*
progress: flatten
progress: setundef -undriven -anyseq w:*free_data*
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
bm_ram_1r1w_free.sv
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
