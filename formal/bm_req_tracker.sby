# Intake of the request tracker at 8 read trackers with abstract read and write sides.
# prove: allocation and same-line dependencies, unbounded (k-induction).
# order: the same plus the per-ID predecessor, bounded at 14 cycles.
[tasks]
prove
order

[options]
prove: mode prove
prove: depth 4
order: mode bmc
order: depth 14

[engines]
smtbmc yices

[script]
prove: read_slang bm_pkg.sv bm_trk_pkg.sv bm_trk_cfg.sv bm_trk_intake.sv bm_req_tracker_props.sv --top bm_req_tracker_props
order: read_slang -DCHECK_ID_ORDER bm_pkg.sv bm_trk_pkg.sv bm_trk_cfg.sv bm_trk_intake.sv bm_req_tracker_props.sv --top bm_req_tracker_props
prep -top bm_req_tracker_props

[files]
../rtl/bm_pkg.sv
../rtl/bm_trk_pkg.sv
../rtl/bm_trk_cfg.sv
../rtl/bm_trk_intake.sv
bm_req_tracker_props.sv
