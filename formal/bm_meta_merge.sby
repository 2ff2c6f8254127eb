# Miss registers and replay store of the metadata cache (8 registers, 4 sets, 4 replay entries)
# with the decision stage between them and free memory, eviction buffer and tree engine.
# prove: unbounded (PDR). cover: the cases checked are reachable.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --no-synthesis-define bm_pkg.sv bm_rr_arb.sv bm_meta_mshr.sv bm_meta_replay.sv bm_meta_merge_props.sv --top bm_meta_merge_props
prep -top bm_meta_merge_props

[files]
../rtl/bm_pkg.sv
../rtl/bm_rr_arb.sv
../rtl/bm_meta_mshr.sv
../rtl/bm_meta_replay.sv
bm_meta_merge_props.sv
