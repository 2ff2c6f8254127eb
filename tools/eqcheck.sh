#!/usr/bin/env bash
# Routed netlist of one unit against its RTL: eqcheck.sh UNIT UNIT_DIR [PARAM=VALUE..]
set -euo pipefail

unit=$1
unit_dir=$2
shift 2

root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(ls "$unit_dir"/flow/results/asap7/*/base/6_final.v)

params=()
for assignment in "$@"; do
  params+=(-G "$assignment")
done

ROOT=$root
source "$root/tools/asap7_libs.sh"

# The checker refuses inputs in its own folder and paths through links, so the inputs go one
# folder below a real path
work=$(realpath -m "$unit_dir/eqcheck")
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$unit_dir/synth/stages" "$work/in/stages"

# The reference comes from the copy of the sources that synthesis read
if ! gatesyn ref --top "$unit" "${params[@]}" "${lib_args[@]}" -o "$work/in/ref.v" \
  --findings "$work/in/ref.found" -f "$unit_dir/synth/src/$unit.f" >"$work/ref.log" 2>&1; then
  tail -n 20 "$work/ref.log"
  echo "$unit: reference not written (log $work/ref.log)"
  exit 1
fi

# Any x, undriven net or case pragma of the RTL would need dont_care, which proves less
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.found"; then
  golden_x=dont_care
fi

# A unit without registers, such as the top-level glue, has no clock or reset to name
sequential=0
grep -Eq '^\s*input\s+clk_i\s*;' "$work/in/ref.v" && sequential=1

# The proof is tried from any power-up state first. Without an answer it is tried again from
# reset, which some units need because their netlist can power up in states the RTL lacks.
write_job() {
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " "${slow_libs[@]}" | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  if [[ $sequential -eq 1 ]]; then
    echo "clock: ['clk_i']"
    [[ $1 == reset ]] && printf "reset: {rst_ni: 0}\nreset_cycles: 2\n"
  fi
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: ${EQCHECK_WALL:-3600}"
  echo "threads: ${PNR_CORES:-2}"
}

for start in power_up reset; do
  write_job $start >"$work/job.yaml"
  set +e
  (cd "$work" && nice -n 10 eqcheck --config job.yaml >"eqcheck_$start.log" 2>&1)
  status=$?
  set -e
  cp "$work/eqcheck_$start.log" "$work/eqcheck.log"
  [[ $status -ne 2 || $sequential -eq 0 ]] && break
done

case $status in
  0) echo "$unit: routed netlist equivalent to the RTL (golden_x $golden_x, from $start)" ;;
  1) echo "$unit: routed netlist NOT equivalent (log $work/eqcheck.log)" ;;
  2) echo "$unit: equivalence check gave no answer (log $work/eqcheck.log)" ;;
  *) echo "$unit: equivalence check could not run, exit $status (log $work/eqcheck.log)" ;;
esac
exit $status
