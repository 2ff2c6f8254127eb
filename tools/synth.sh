#!/usr/bin/env bash
# Synthesis of one unit at the ASAP7 slow corner: synth.sh TOP FILE_LIST OUT_DIR [PARAM=VALUE..]
set -euo pipefail

top=$1
file_list=$2
out_dir=$3
shift 3

# Top parameters from the arguments and from SYNTH_PARAMS, each build in its own folder
params=()
for assignment in "$@" ${SYNTH_PARAMS:-}; do
  params+=(-G "$assignment")
  out_dir=${out_dir}_$assignment
done
threads=${SYNTH_THREADS:-$(nproc)}
root=$(cd "$(dirname "$0")/.." && pwd)
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
nldm=$platform/lib/NLDM

# Standard cells first, since the first library sets the time unit, then the macros
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$nldm/asap7sc7p5t_$group")
done
for model in "$root"/dv/macros/fake*.sv; do
  libs+=(--lib "$nldm/$(basename "$model" .sv).lib")
done

dont_use=()
for pattern in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'; do
  dont_use+=(--dont-use "$pattern")
done

# Every module keeps its own section in the cell report, and logic is still optimised across the
# module borders
mkdir -p "$out_dir"
rm -f "$out_dir/$top.stat" "$out_dir/$top.v"
set +e
gatesyn --top "$top" "${params[@]}" "${libs[@]}" "${dont_use[@]}" --sdc "$root/syn/bm.sdc" \
  --reset rst_ni --same-polarity --hierarchical --across --threads "$threads" \
  --stat "$out_dir/$top.stat" -o "$out_dir/$top.v" -f "$file_list" >"$out_dir/$top.log" 2>&1
status=$?
set -e

result=$(grep -F '[FLOW-040]' "$out_dir/$top.log" || true)
if [[ $status -ne 0 || -z $result ]]; then
  tail -n 20 "$out_dir/$top.log"
  echo "$top: synthesis failed (log $out_dir/$top.log)"
  exit 1
fi

period=$(sed -nE 's/^set clock_period ([0-9]+).*/\1/p' "$root/syn/bm.sdc")
cells=$(sed -nE 's/.*FLOW-040\] ([0-9]+) cells.*/\1/p' <<<"$result")
if [[ $result =~ ([0-9]+)\ ps\ to\ spare ]]; then
  slack=${BASH_REMATCH[1]}
elif [[ $result =~ by\ ([0-9]+)\ ps ]]; then
  slack=-${BASH_REMATCH[1]}
else
  slack=unknown
fi
echo "$top: $cells cells, worst setup slack $slack ps at $period ps (slow corner)"
echo "${result#*\] }"
latest=$(grep -F '[FLOW-046]' "$out_dir/$top.log" || true)
[[ -n $latest ]] && echo "${latest#*\] }"

# Cells and registers per unit
python3 "$root/tools/synth_report.py" "$out_dir/$top.stat" "$out_dir/$top.v" "$out_dir/$top.log"
[[ $slack != unknown && $slack -ge 0 ]]
