#!/usr/bin/env bash
# Synthesis and layout of one unit: pnr.sh UNIT OUT_DIR [PARAM=VALUE..]
set -euo pipefail

unit=$1
out_dir=$2
shift 2

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cores=${PNR_CORES:-2}

params=()
for assignment in "$@"; do
  params+=(-G "$assignment")
done

# Flat netlist for the flow, with the stage folder that the equivalence check takes as hints
ROOT=$root
source "$root/tools/asap7_libs.sh"

synth_dir=$out_dir/synth
rm -rf "$synth_dir" "$out_dir/flow"
mkdir -p "$synth_dir/src"
start=$(date +%s)

# Synthesis and the equivalence reference read one copy of the sources, so an edit during the
# layout cannot make the proof compare two versions
file_list=$synth_dir/src/$unit.f
: >"$file_list"
while read -r source; do
  [[ -z $source || $source == \#* ]] && continue
  cp "$root/$source" "$synth_dir/src/"
  echo "$(realpath "$synth_dir/src/$(basename "$source")")" >>"$file_list"
done <"$root/rtl/$unit.f"

if ! nice -n 10 gatesyn --top "$unit" "${params[@]}" "${lib_args[@]}" "${dont_use_args[@]}" \
  --sdc "$root/syn/bm.sdc" --reset rst_ni --same-polarity --threads "$cores" \
  --stages "$synth_dir/stages" -o "$synth_dir/$unit.v" -f "$file_list" \
  >"$synth_dir/$unit.log" 2>&1; then
  tail -n 20 "$synth_dir/$unit.log"
  echo "$unit: synthesis failed (log $synth_dir/$unit.log)"
  exit 1
fi
grep -F '[FLOW-040]' "$synth_dir/$unit.log" || true

# laypnr's tree builder spends up to a tenth of the period on skew on purpose. In the request
# tracker, the tree engine and the metadata cache that put registers up to 150 ps behind a
# balanced tree, and each input then needed that much more hold padding, so their trees are held
# to 60 ps of skew.
flow_vars=()
if [[ $unit == bm_req_tracker || $unit == bm_tree_engine || $unit == bm_meta_cache ]]; then
  flow_vars+=("CTS_ARGS=-sink_clustering_enable -repair_clock_nets -max_skew 60")
fi

# Stock flow on the router binary, resets timed from placement on, with a timing repair on
# extracted wires after detailed routing (pnr_routed_repair.tcl). The flow's make must not
# inherit the jobs, -k or variables of a calling make (make pnr PNR_JOBS=4), which break its order.
set +e
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES nice -n 10 make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  DESIGN_NAME="$unit" WORK_HOME="$(realpath "$out_dir")/flow" \
  SYNTH_NETLIST_FILES="$(realpath "$synth_dir/$unit.v")" \
  OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES="$cores" BM_TIME_RESET=1 \
  POST_DETAIL_ROUTE_TCL="$root/tools/pnr_routed_repair.tcl" "${flow_vars[@]}" \
  >"$out_dir/flow.log" 2>&1
status=$?
set -e
echo "$unit: flow exit $status, $(($(date +%s) - start)) s (log $out_dir/flow.log)"
exit $status
