#!/usr/bin/env bash
# Applies one row of the mutant table to a copy of rtl/ and runs its killing test
# Exit status: 0 killed, 1 survived, 2 no build, 3 line gone or bad row, 4 wall-clock time-out
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
sim_run=$(realpath "${SIM_RUN:?SIM_RUN names the simulator script}")
timeout_s=${TEST_TIMEOUT:-900}
id=$1

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z $row ]]; then
  echo "$id: no such row"
  exit 3
fi
IFS=$'\t' read -r _ unit file line old new test _ <<<"$row"

work=$root/build/mutants/$id
rm -rf "$work"
mkdir -p "$work"
cp -r "$root/rtl" "$work/rtl"
ln -s "$root/dv" "$work/dv"

# Replace the first match of the old text on the named line
if ! python3 "$root/scripts/mutant_apply.py" "$work/$file" "$line" "$old" "$new"; then
  echo "$id: line gone ($file:$line no longer holds the old text)"
  exit 3
fi

# Killing test: unit[/variant]:sim|verilator:seed or top/test:sim:seed
IFS=: read -r name runner seed <<<"$test"
extra=()
c_list=
if [[ $name == top/* ]]; then
  top=tb_top
  list=dv/top/tb.f
  c_list=dv/top/c_files
  read -r _ _ overrides < <(awk -v t="${name#top/}" '$1 == t' "$root/dv/top/tests.txt")
  # shellcheck disable=SC2206
  extra=(-- +TEST="${name#top/}" ${overrides:-})
else
  unit_name=${name%%/*}
  variant=${name#"$unit_name"}
  top=tb_$unit_name
  list=dv/unit/$unit_name/tb${variant:+_${variant#/}}.f
  c_list=dv/unit/$unit_name/c_files
fi
c_files=()
if [[ -f $root/$c_list ]]; then
  mapfile -t c_files < <(grep -v '^\s*\(#\|$\)' "$root/$c_list")
fi

cd "$work"
log=$work/test.log
case $runner in
  sim)
    if ! "$sim_run" --build-only "$work/sim" "$top" "$seed" "$list" "${c_files[@]}" "${extra[@]}" \
        >"$work/build.log" 2>&1; then
      echo "$id: no build (log ${work#"$root"/}/build.log)"
      exit 2
    fi
    timeout "$timeout_s" "$sim_run" "$work/sim" "$top" "$seed" "$list" "${c_files[@]}" "${extra[@]}" \
      >"$log" 2>&1
    status=$?
    ;;
  verilator)
    svdpi_dir=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
    if ! verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps -j 2 -f "$list" \
        "${c_files[@]}" --top-module "$top" -Mdir "$work/verilator" -CFLAGS "-O1 -I$svdpi_dir" \
        -LDFLAGS -lcrypto >"$work/build.log" 2>&1; then
      echo "$id: no build (log ${work#"$root"/}/build.log)"
      exit 2
    fi
    timeout "$timeout_s" "$work/verilator/V$top" +verilator+seed+"$seed" >"$log" 2>&1
    status=$?
    ;;
  *)
    echo "$id: unknown runner in test '$test'"
    exit 3
    ;;
esac

# A wall-clock time-out is no kill; only the testbench's own cycle watchdog counts
if [[ $status -eq 124 ]]; then
  echo "$id: timed out, not a kill ($unit, $test)"
  exit 4
fi
if [[ $status -ne 0 ]] || ! grep -q '^PASS' "$log" || grep -q '^FAIL' "$log"; then
  reason="test failure"
  grep -qi 'watchdog' "$log" && reason="watchdog"
  echo "$id: killed by $reason ($unit, $test)"
  exit 0
fi
echo "$id: survived ($unit, $test, $file:$line)"
exit 1
