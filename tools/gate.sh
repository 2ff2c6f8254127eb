#!/usr/bin/env bash
# Synthesized default build in the simulator with the kit's cell models: gate.sh OUT_DIR [TEST] [SEED]
set -euo pipefail

out_dir=$1
test=${2:-smoke}
seed=${3:-1}

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
ROOT=$root
source "$root/tools/asap7_libs.sh"
mkdir -p "$out_dir"

# Netlist of the default build, or the one given in GATE_NETLIST
netlist=$out_dir/bm_top.v
if [[ -n ${GATE_NETLIST:-} ]]; then
  cp "$GATE_NETLIST" "$netlist"
else
  if ! nice -n 10 gatesyn --top bm_top "${lib_args[@]}" "${dont_use_args[@]}" \
    --sdc syn/bm.sdc --reset rst_ni --same-polarity --threads "${SYNTH_THREADS:-2}" \
    -o "$netlist" -f rtl/bm_top.f >"$out_dir/synth.log" 2>&1; then
    tail -n 20 "$out_dir/synth.log"
    echo "gate: synthesis failed (log $out_dir/synth.log)"
    exit 1
  fi
  grep -F '[FLOW-040]' "$out_dir/synth.log" || true
fi

# The testbench sets the top's parameters, which the netlist no longer has, so they are added
# back with their default values
sed -i -E '0,/^module bm_top\(/s//module bm_top #(\n    parameter int unsigned META_CACHE_KB = 16,\n    parameter int unsigned NUM_READ_TRACKERS = 32\n) (/' \
  "$netlist"
grep -q 'parameter int unsigned NUM_READ_TRACKERS' "$netlist"

# Testbench without the RTL, its probes, views and bound checkers, which look inside the units
file_list=$out_dir/tb_gate.f
{
  echo +define+BM_GATE_LEVEL
  grep -h '^rtl/bm_.*pkg\.sv$' rtl/bm_top.f
  echo "$netlist"
  ls "$platform"/verilog/stdcell/*RVT*.v "$platform/verilog/stdcell/empty.v"
  ls dv/macros/*.sv | grep -v '/ICG'
  grep -Ev '^-f rtl/|_probe\.sv$|^dv/top/bm_tb_.*_view\.sv$|^\+define\+BM_TB_TREE_VIEWS$|^dv/checkers/' \
    dv/top/tb.f
  echo dv/checkers/bm_gate_known_check.sv
} >"$file_list"

# Cell timing is off, so the netlist runs on zero delays from an unknown start
set +e
nice -n 10 "$root/tools/sim_run.sh" "$out_dir/sim" tb_top "$seed" "$file_list" $(cat dv/top/c_files) -- \
  -nospecify +TEST="$test" >"$out_dir/$test.log" 2>&1
status=$?
set -e
grep -E '^gate:|Error|error:' "$out_dir/$test.log" | head -n 20 || true
tail -n 3 "$out_dir/$test.log"
if [[ $status -ne 0 ]] || ! grep -q '^gate: control outputs checked on [1-9][0-9]* cycles, unknown on 0$' \
  "$out_dir/$test.log"; then
  echo "gate: $test FAILED (log $out_dir/$test.log)"
  exit 1
fi
echo "gate: $test passed on the synthesized netlist, control outputs known after reset"
